// Recovery request port
// TEAM RULES, READ BEFORE WRITING THIS FILE: /work/build/common_designer.txt binds you
// (setting, house rules, style, registries, standards, deadline 09:50 UTC, report). Never commit.
// Delete these three lines when you write the body.

module pfh_req_out
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    pfh_req_if.port            req     [NUM_FEEDS],
    output logic [LINE_DW-1:0] m_tdata,
    output logic               m_tlast,
    output logic               m_tvalid,
    input  logic               m_tready
);

endmodule
