// Top-level reset cover points

module pfh_top_cover #(
    parameter int unsigned NUM_LINES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_LINES-1:0] s_line_tvalid,
    input logic [NUM_LINES-1:0] s_line_tready,
    input logic [NUM_LINES-1:0] s_line_tlast,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_rvalid
);

  logic [NUM_LINES-1:0] frame_open;
  logic                 address_open;
  logic                 data_open;
  logic                 rst_n_q;
  logic                 reset_start;

  // Track frames and write halves that the block has taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open   <= '0;
      address_open <= 1'b0;
      data_open    <= 1'b0;
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (s_line_tvalid[l] && s_line_tready[l]) frame_open[l] <= !s_line_tlast[l];
      end
      if (s_axil_awvalid && s_axil_awready) address_open <= !(s_axil_wvalid && s_axil_wready);
      else if (s_axil_wvalid && s_axil_wready) address_open <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) data_open <= !(s_axil_awvalid && s_axil_awready);
      else if (s_axil_awvalid && s_axil_awready) data_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) rst_n_q <= rst_n;

  assign reset_start = rst_n_q && !rst_n;

  // Reset falls on a frame or an access in progress
  c_reset_mid_frame :
  cover property (@(posedge clk) reset_start && (frame_open != '0));

  c_reset_mid_access :
  cover property (@(posedge clk) reset_start && (address_open || data_open || s_axil_bvalid ||
      s_axil_rvalid || s_axil_awvalid || s_axil_wvalid || s_axil_arvalid));

endmodule

bind pfh_top pfh_top_cover #(
    .NUM_LINES(NUM_LINES)
) u_top_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_line_tvalid (s_line_tvalid),
    .s_line_tready (s_line_tready),
    .s_line_tlast  (s_line_tlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_rvalid (s_axil_rvalid)
);
