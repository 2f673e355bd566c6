// Feed flush status

module pfh_feed_flush
  import pfh_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the enable bit is read
    input  feed_cfg_t           feed_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           pfh_flush_if.monitor flush,
    output logic                flushing
);

  // Records still between the framer and the output register hold tickets
  logic records_inside;
  logic busy;
  logic busy_q;

  assign records_inside = flush.framer_ticket != flush.output_ticket;
  assign busy = flush.tracker_busy || flush.sched_busy || flush.request_valid ||
      flush.framer_busy || records_inside;

  // Start at the disable point and end for good once the feed has no work left, so that packets
  // reaching the tracker of a disabled feed cannot raise the flag again. The flag follows the
  // work a cycle late, so that no path runs from a busy input to the output, and it is set in the
  // disable cycle itself, which that delay would otherwise miss.
  logic enable_q;
  logic pending;

  assign flushing = !feed_cfg.enable && (enable_q || (pending && busy_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      pending  <= 1'b0;
      busy_q   <= 1'b0;
    end else begin
      enable_q <= feed_cfg.enable;
      pending  <= flushing;
      busy_q   <= busy;
    end
  end

endmodule
