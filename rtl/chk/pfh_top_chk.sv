// Top-level checker

module pfh_top_chk #(
    parameter int unsigned NUM_LINES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_LINES-1:0] s_line_tready,
    input logic                 s_rcv_tready,
    input logic                 m_rec_tvalid,
    input logic                 m_req_tvalid,
    input logic                 s_axil_awready,
    input logic                 s_axil_wready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_arready,
    input logic                 s_axil_rvalid
);

  // Every handshake output is low in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> (s_line_tready == '0) && !s_rcv_tready &&
      !m_rec_tvalid && !m_req_tvalid && !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
      !s_axil_arready && !s_axil_rvalid)
  else $error("handshake output high in reset");

  // The line ports take a beat in every cycle outside reset
  a_lines_ready :
  assert property (@(posedge clk) rst_n |-> (s_line_tready == '1))
  else $error("line port held off outside reset");

endmodule

bind pfh_top pfh_top_chk #(
    .NUM_LINES(NUM_LINES)
) u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_line_tready (s_line_tready),
    .s_rcv_tready  (s_rcv_tready),
    .m_rec_tvalid  (m_rec_tvalid),
    .m_req_tvalid  (m_req_tvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid)
);
