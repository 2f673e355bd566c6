// Ingress match table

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
