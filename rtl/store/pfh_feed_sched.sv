// Feed scheduler

module pfh_feed_sched
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC    = 9,
    parameter int unsigned NUM_FEEDS  = 4,
    parameter int unsigned FEED_INDEX = 0
) (
    input logic           clk,
    input logic           rst_n,
    pfh_cmd_if.sched      cmd,
    pfh_feedpath_if.sched feedpath,
    pfh_drain_if.sched    drain,
    pfh_path_if.dst       drain_data,
    pfh_path_if.src       out,
    pfh_status_if.sched   status
);

endmodule
