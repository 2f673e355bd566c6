// Record sequencer

module pfh_record_seq
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    pfh_res_if.dst           res      [NUM_ENGINES],
    pfh_ins_if.dst           ins      [NUM_FEEDS],
    output logic [REC_W-1:0] m_tdata,
    output logic             m_tvalid,
    input  logic             m_tready,
    pfh_cnt_if.output_       cnt
);

endmodule
