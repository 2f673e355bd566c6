// Recovery request port checker

module pfh_req_out_chk
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [LINE_DW-1:0] m_tdata,
    input logic               m_tlast,
    input logic               m_tvalid,
    input logic               m_tready,

    input logic                 take,
    input logic [NUM_FEEDS-1:0] grant,
    input logic [          7:0] feed
);

  localparam int unsigned BEAT_W = $clog2(REQ_BEATS);

  logic [BEAT_W-1:0] beat;
  logic              accept;

  assign accept = m_tvalid && m_tready;

  // Count accepted beats of the current request
  always_ff @(posedge clk) begin
    if (!rst_n) beat <= '0;
    else if (accept) beat <= beat + 1'b1;
  end

  // No valid in the cycle after a reset edge
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_tvalid);

  // Data and last hold until accepted
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tlast
  ));

  // Four beats, last on the fourth only
  a_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> (m_tlast == (beat == BEAT_W'(REQ_BEATS - 1))));

  // The first beat carries the tag and an existing feed
  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && (beat == '0) |-> (m_tdata[63:56] == REQ_TAG) &&
      (32'(m_tdata[55:48]) < NUM_FEEDS) && (m_tdata[47:0] == '0));

  // A request is taken from a feed only between requests, and from one feed at a time
  a_take_between :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !m_tvalid && (beat == '0));

  a_one_feed :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> $onehot(grant));

  // Beats of one request come from one latched request, so requests never interleave
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) (beat != '0) |-> $stable(feed));

  // Once started, a request is sent without a gap in valid
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !m_tlast |=> m_tvalid);

endmodule

bind pfh_req_out pfh_req_out_chk #(
    .NUM_FEEDS(NUM_FEEDS)
) u_pfh_req_out_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .m_tdata (m_tdata),
    .m_tlast (m_tlast),
    .m_tvalid(m_tvalid),
    .m_tready(m_tready),
    .take    (take),
    .grant   (grant),
    .feed    (8'(cur_feed))
);
