// Message framer

module pfh_msg_framer
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS  = 4,
    parameter int unsigned FEED_INDEX = 0
) (
    input logic         clk,
    input logic         rst_n,
    pfh_cfg_if.unit     cfg,
    pfh_path_if.dst     in,
    pfh_msg_if.src      msg,
    pfh_ins_if.src      ins,
    pfh_end_if.framer   end_rep,
    pfh_ucode_if.framer ucode,
    pfh_cnt_if.framer   cnt
);

endmodule
