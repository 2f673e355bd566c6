// Feed flush synthesis wrapper

module pfh_feed_flush_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic      clk,
    input  logic      rst_n,
    input  feed_cfg_t feed_cfg,
    input  logic      tracker_busy,
    input  logic      sched_busy,
    input  logic      request_valid,
    input  logic      framer_busy,
    input  ticket_t   framer_ticket,
    input  ticket_t   output_ticket,
    output logic      flushing
);

  pfh_flush_if flush ();

  // Connect the flush progress
  assign flush.tracker_busy  = tracker_busy;
  assign flush.sched_busy    = sched_busy;
  assign flush.request_valid = request_valid;
  assign flush.framer_busy   = framer_busy;
  assign flush.framer_ticket = framer_ticket;
  assign flush.output_ticket = output_ticket;

  pfh_feed_flush u_flush (
      .clk     (clk),
      .rst_n   (rst_n),
      .feed_cfg(feed_cfg),
      .flush   (flush),
      .flushing(flushing)
  );
endmodule
