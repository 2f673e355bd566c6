// Engine dispatch

module pfh_engine_dispatch
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4
) (
    input logic          clk,
    input logic          rst_n,
    pfh_msg_if.dst       in     [NUM_FEEDS],
    pfh_msg_if.src       out    [NUM_ENGINES],
    pfh_status_if.reader status
);

endmodule
