// Request output synthesis wrapper

module pfh_req_out_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS   = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic     [NUM_FEEDS-1:0]       req_valid,
    output logic     [NUM_FEEDS-1:0]       req_ready,
    input  session_t [NUM_FEEDS-1:0]       req_session,
    input  seq_t     [NUM_FEEDS-1:0]       req_first,
    input  logic     [NUM_FEEDS-1:0][63:0] req_count,
    output logic     [  LINE_DW-1:0]       m_tdata,
    output logic                           m_tlast,
    output logic                           m_tvalid,
    input  logic                           m_tready
);

  pfh_req_if req[NUM_FEEDS] ();

  // Connect the feed requests
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign req[feed].valid   = req_valid[feed];
    assign req_ready[feed]   = req[feed].ready;
    assign req[feed].session = req_session[feed];
    assign req[feed].first   = req_first[feed];
    assign req[feed].count   = req_count[feed];
  end

  pfh_req_out #(
      .NUM_FEEDS(NUM_FEEDS)
  ) u_req_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .m_tdata (m_tdata),
      .m_tlast (m_tlast),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready)
  );
endmodule
