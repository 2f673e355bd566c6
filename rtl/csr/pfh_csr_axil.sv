// AXI4-Lite slave front end

module pfh_csr_axil #(
    parameter int unsigned AXIL_AW = 18
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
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
    input  logic               s_axil_rready,

    // Write request, held until done
    output logic               wr_valid,
    output logic [AXIL_AW-1:0] wr_addr,
    output logic [       31:0] wr_data,
    input  logic               wr_done,
    input  logic               wr_error,

    // Read request, held until done
    output logic               rd_valid,
    output logic [AXIL_AW-1:0] rd_addr,
    input  logic               rd_done,
    input  logic               rd_error,
    input  logic [       31:0] rd_data
);

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  logic aw_full;
  logic w_full;
  logic ar_full;
  logic b_pending;
  logic r_pending;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every access is a whole word, so the strobes are not used
  logic [3:0] unused_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_wstrb = s_axil_wstrb;

  // Accept one address and one data beat per write, from the first cycle out of reset
  assign s_axil_awready = !aw_full;
  assign s_axil_wready = !w_full;
  assign s_axil_arready = !ar_full;

  assign wr_valid = aw_full && w_full && !b_pending;
  assign rd_valid = ar_full && !r_pending;

  assign s_axil_bvalid = b_pending;
  assign s_axil_rvalid = r_pending;

  // Write channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full      <= 1'b0;
      w_full       <= 1'b0;
      b_pending    <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
      wr_addr      <= '0;
      wr_data      <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full <= 1'b1;
        wr_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full  <= 1'b1;
        wr_data <= s_axil_wdata;
      end
      if (wr_valid && wr_done) begin
        b_pending <= 1'b1;
        s_axil_bresp <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        b_pending <= 1'b0;
        aw_full   <= 1'b0;
        w_full    <= 1'b0;
      end
    end
  end

  // Read channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full      <= 1'b0;
      r_pending    <= 1'b0;
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
      rd_addr      <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full <= 1'b1;
        rd_addr <= s_axil_araddr;
      end
      if (rd_valid && rd_done) begin
        r_pending <= 1'b1;
        s_axil_rresp <= rd_error ? RESP_SLVERR : RESP_OKAY;
        s_axil_rdata <= rd_error ? '0 : rd_data;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        r_pending <= 1'b0;
        ar_full   <= 1'b0;
      end
    end
  end

endmodule
