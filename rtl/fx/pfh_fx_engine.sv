// Field-extraction engine

module pfh_fx_engine
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_ENGINES  = 4,
    parameter int unsigned ENGINE_INDEX = 0
) (
    input logic         clk,
    input logic         rst_n,
    pfh_cfg_if.unit     cfg,
    pfh_ucode_if.engine ucode,
    pfh_msg_if.dst      msg,
    pfh_res_if.src      res
);

endmodule
