// Recovery request port

module pfh_req_out
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
           pfh_req_if.port               req     [NUM_FEEDS],
    output logic           [LINE_DW-1:0] m_tdata,
    output logic                         m_tlast,
    output logic                         m_tvalid,
    input  logic                         m_tready
);

  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;

  logic     [ NUM_FEEDS-1:0] pending;
  logic     [ NUM_FEEDS-1:0] grant;
  logic     [FEED_IDX_W-1:0] grant_index;
  logic                      grant_valid;
  session_t                  pend_session[NUM_FEEDS];
  seq_t                      pend_first  [NUM_FEEDS];
  logic     [          63:0] pend_count  [NUM_FEEDS];

  logic                      busy;
  logic     [           1:0] beat;
  logic     [FEED_IDX_W-1:0] cur_feed;
  session_t                  cur_session;
  seq_t                      cur_first;
  logic     [          63:0] cur_count;
  logic                      take;

  // Flatten the feed requests
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    assign pending[f]      = req[f].valid;
    assign pend_session[f] = req[f].session;
    assign pend_first[f]   = req[f].first;
    assign pend_count[f]   = req[f].count;
    assign req[f].ready    = take && grant[f];
  end

  pfh_rr_arb #(
      .N(NUM_FEEDS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pending),
      .advance    (take),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign take = grant_valid && !busy;

  // Latch one whole request, then send its four beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      beat <= '0;
    end else if (take) begin
      busy <= 1'b1;
      beat <= '0;
    end else if (busy && m_tready) begin
      beat <= beat + 1'b1;
      if (beat == 2'(REQ_BEATS - 1)) busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      cur_feed    <= grant_index;
      cur_session <= pend_session[grant_index];
      cur_first   <= pend_first[grant_index];
      cur_count   <= pend_count[grant_index];
    end
  end

  // Select the beat
  always_comb begin
    unique case (beat)
      2'd0: m_tdata = {REQ_TAG, 8'(cur_feed), 48'd0};
      2'd1: m_tdata = cur_session;
      2'd2: m_tdata = cur_first;
      default: m_tdata = cur_count;
    endcase
  end

  assign m_tvalid = busy;
  assign m_tlast  = busy && (beat == 2'(REQ_BEATS - 1));

endmodule
