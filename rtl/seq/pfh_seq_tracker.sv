// Line arbiter and sequence tracker
// TEAM RULES, READ BEFORE WRITING THIS FILE: /work/build/common_designer.txt binds you
// (setting, house rules, style, registries, standards, deadline 09:50 UTC, report). Never commit.
// Delete these three lines when you write the body.

module pfh_seq_tracker
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 9,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned FEED_INDEX   = 0,
    parameter int unsigned STORE_BLOCKS = 4096
) (
    input logic             clk,
    input logic             rst_n,
    pfh_cfg_if.unit         cfg,
    pfh_desc_if.tracker     desc,
    pfh_verdict_if.tracker  verdict,
    pfh_cmd_if.tracker      cmd,
    pfh_store_ctl_if.tracker store,
    pfh_end_if.tracker      end_rep,
    pfh_gap_if.tracker      gap,
    pfh_status_if.tracker   status,
    pfh_cnt_if.tracker      cnt
);

endmodule
