// Ingress filter
// TEAM RULES, READ BEFORE WRITING THIS FILE: /work/build/common_designer.txt binds you
// (setting, house rules, style, registries, standards, deadline 09:50 UTC, report). Never commit.
// Delete these three lines when you write the body.

module pfh_ingress_filter
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES  = 8,
    parameter int unsigned LINE_INDEX = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [LINE_DW-1:0] s_tdata,
    input  logic [LINE_KW-1:0] s_tkeep,
    input  logic               s_tlast,
    input  logic               s_tuser,
    input  logic               s_tvalid,
    output logic               s_tready,
    input  logic [ TIME_W-1:0] ptp_tod,
    pfh_match_if.filter        match,
    pfh_ingress_if.filter      out,
    pfh_cnt_if.ingress         cnt
);

endmodule
