// Record stream fault for the output checker

module pfh_rec_fault_top
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    parameter int unsigned AXIL_AW     = 18
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_LINES-1:0][LINE_DW-1:0] s_line_tdata,
    input  logic [NUM_LINES-1:0][LINE_KW-1:0] s_line_tkeep,
    input  logic [NUM_LINES-1:0]              s_line_tlast,
    input  logic [NUM_LINES-1:0]              s_line_tuser,
    input  logic [NUM_LINES-1:0]              s_line_tvalid,
    output logic [NUM_LINES-1:0]              s_line_tready,

    input logic [TIME_W-1:0] ptp_tod,

    output logic [REC_W-1:0] m_rec_tdata,
    output logic             m_rec_tvalid,
    input  logic             m_rec_tready,

    output logic [LINE_DW-1:0] m_req_tdata,
    output logic               m_req_tlast,
    output logic               m_req_tvalid,
    input  logic               m_req_tready,

    input  logic [LINE_DW-1:0] s_rcv_tdata,
    input  logic [LINE_KW-1:0] s_rcv_tkeep,
    input  logic               s_rcv_tlast,
    input  logic               s_rcv_tuser,
    input  logic               s_rcv_tvalid,
    output logic               s_rcv_tready,

    input  logic [AXIL_AW-1:0] s_axil_awaddr,
    input  logic               s_axil_awvalid,
    output logic               s_axil_awready,
    input  logic [       31:0] s_axil_wdata,
    input  logic [        3:0] s_axil_wstrb,
    input  logic               s_axil_wvalid,
    output logic               s_axil_wready,
    output logic [        1:0] s_axil_bresp,
    output logic               s_axil_bvalid,
    input  logic               s_axil_bready,
    input  logic [AXIL_AW-1:0] s_axil_araddr,
    input  logic               s_axil_arvalid,
    output logic               s_axil_arready,
    output logic [       31:0] s_axil_rdata,
    output logic [        1:0] s_axil_rresp,
    output logic               s_axil_rvalid,
    input  logic               s_axil_rready
);

  localparam int unsigned IndexLsb = 48;
  localparam int unsigned IndexW = 16;
  localparam int unsigned SeqLsb = 64;
  localparam int unsigned SeqW = 64;
  localparam int unsigned FlagOutOfOrder = 9;
  localparam int unsigned PlantAt = 5;

  logic [ REC_W-1:0] core_tdata;
  logic              live;
  logic              plant;
  logic              planted;
  logic [       7:0] live_count;
  logic [  SeqW-1:0] last_sequence;
  logic [IndexW-1:0] last_index;

  pfh_top_core #(
      .NUM_LINES  (NUM_LINES),
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES),
      .STORE_KIB  (STORE_KIB),
      .STORE_BANKS(STORE_BANKS),
      .AXIL_AW    (AXIL_AW)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_line_tdata  (s_line_tdata),
      .s_line_tkeep  (s_line_tkeep),
      .s_line_tlast  (s_line_tlast),
      .s_line_tuser  (s_line_tuser),
      .s_line_tvalid (s_line_tvalid),
      .s_line_tready (s_line_tready),
      .ptp_tod       (ptp_tod),
      .m_rec_tdata   (core_tdata),
      .m_rec_tvalid  (m_rec_tvalid),
      .m_rec_tready  (m_rec_tready),
      .m_req_tdata   (m_req_tdata),
      .m_req_tlast   (m_req_tlast),
      .m_req_tvalid  (m_req_tvalid),
      .m_req_tready  (m_req_tready),
      .s_rcv_tdata   (s_rcv_tdata),
      .s_rcv_tkeep   (s_rcv_tkeep),
      .s_rcv_tlast   (s_rcv_tlast),
      .s_rcv_tuser   (s_rcv_tuser),
      .s_rcv_tvalid  (s_rcv_tvalid),
      .s_rcv_tready  (s_rcv_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready)
  );

  // Pick the live message records of feed 0
  assign live = core_tdata[7:0] == 8'd0 && !core_tdata[FlagOutOfOrder] && core_tdata[19:16] == 4'd0;
  assign plant = live && !planted && live_count == 8'(PlantAt);

  // Repeat the last live unit under the next index, once
  always_comb begin
    m_rec_tdata = core_tdata;
    if (plant) begin
      m_rec_tdata[SeqLsb+:SeqW] = last_sequence;
      m_rec_tdata[IndexLsb+:IndexW] = last_index + 1'b1;
    end
  end

  // Follow the accepted live records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      planted <= 1'b0;
      live_count <= '0;
      last_sequence <= '0;
      last_index <= '0;
    end else if (m_rec_tvalid && m_rec_tready && live) begin
      live_count <= live_count + 1'b1;
      last_sequence <= m_rec_tdata[SeqLsb+:SeqW];
      last_index <= m_rec_tdata[IndexLsb+:IndexW];
      if (plant) planted <= 1'b1;
    end
  end

endmodule
