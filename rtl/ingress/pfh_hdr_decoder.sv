// Application header decoder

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
