// Feed flush checker

module pfh_feed_flush_chk (
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic enable_q,
    input logic pending,
    input logic busy,
    input logic busy_q
);

  // Once flushed, a disabled feed stays idle whatever traffic reaches it
  a_idle_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !enable && !enable_q && !pending |-> !busy && !busy_q);
endmodule

bind pfh_feed_flush pfh_feed_flush_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  (feed_cfg.enable),
    .enable_q(enable_q),
    .pending (pending),
    .busy    (busy),
    .busy_q  (busy_q)
);
