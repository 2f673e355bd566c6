// Application header decoder
// TEAM RULES, READ BEFORE WRITING THIS FILE: /work/build/common_designer.txt binds you
// (setting, house rules, style, registries, standards, deadline 09:50 UTC, report). Never commit.
// Delete these three lines when you write the body.

module pfh_hdr_decoder
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC   = 9,
    parameter int unsigned NUM_FEEDS = 4,
    parameter int unsigned SRC_INDEX = 0,
    parameter logic        RECOVERY  = 1'b0
) (
    input logic          clk,
    input logic          rst_n,
    pfh_ingress_if.snoop in,
    pfh_cfg_if.unit      cfg,
    pfh_desc_if.decoder  desc
);

endmodule
