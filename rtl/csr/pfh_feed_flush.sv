// Feed flush status

module pfh_feed_flush
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS  = 4,
    parameter int unsigned FEED_INDEX = 0
) (
    input  logic                rst_n,
           pfh_cfg_if.unit      cfg,
           pfh_flush_if.monitor flush,
    output logic                flushing
);

  if (FEED_INDEX >= NUM_FEEDS) begin : g_bad_index
    $error("FEED_INDEX out of range");
  end

  // Records still between the framer and the output register hold tickets
  logic records_inside;
  assign records_inside = flush.framer_ticket != flush.output_ticket;

  // Flag a disabled feed with work left anywhere in its path
  assign flushing = rst_n && !cfg.feed[FEED_INDEX].enable && (flush.tracker_busy ||
      flush.sched_busy || flush.request_valid || flush.framer_busy || records_inside);

endmodule
