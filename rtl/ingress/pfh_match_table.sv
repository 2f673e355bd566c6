// Ingress match table
// TEAM RULES, READ BEFORE WRITING THIS FILE: /work/build/common_designer.txt binds you
// (setting, house rules, style, registries, standards, deadline 09:50 UTC, report). Never commit.
// Delete these three lines when you write the body.

module pfh_match_table
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES = 8
) (
    input logic      clk,
    input logic      rst_n,
    pfh_cfg_if.unit  cfg,
    pfh_match_if.table_ match
);

endmodule
