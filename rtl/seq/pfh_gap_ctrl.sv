// Gap and recovery controller
// TEAM RULES, READ BEFORE WRITING THIS FILE: /work/build/common_designer.txt binds you
// (setting, house rules, style, registries, standards, deadline 09:50 UTC, report). Never commit.
// Delete these three lines when you write the body.

module pfh_gap_ctrl
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS  = 4,
    parameter int unsigned FEED_INDEX = 0
) (
    input logic     clk,
    input logic     rst_n,
    pfh_cfg_if.unit cfg,
    pfh_gap_if.gap  gap,
    pfh_req_if.gap  req
);

endmodule
