// Store reader synthesis wrapper

module pfh_store_reader_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    localparam int unsigned BLOCK_DW = BLOCK_BYTES * 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       drain_start_valid,
    output logic                       drain_start_ready,
    input  blk_t                       drain_head,
    input  blk_t                       drain_tail,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic       [  PATH_DW-1:0] out_data,
    output logic       [PATH_NB_W-1:0] out_nbytes,
    output logic                       out_first,
    output logic                       out_last,
    output logic                       out_error,
    output path_meta_t                 out_meta,
    output logic                       lookup_req,
    output blk_t                       lookup_blk,
    input  logic                       lookup_grant,
    input  logic                       lookup_hit,
    input  logic                       set_valid,
    input  blk_t                       set_blk,
    output logic                       read_req,
    output blk_t                       read_blk,
    input  logic                       read_grant,
    input  logic                       read_resp,
    input  logic       [ BLOCK_DW-1:0] read_data,
    output logic                       blink_req,
    output blk_t                       blink_blk,
    input  logic                       blink_grant,
    input  logic                       blink_resp,
    input  blk_t                       blink_data,
    output logic                       plink_req,
    output blk_t                       plink_blk,
    input  logic                       plink_resp,
    input  blk_t                       plink_data,
    output logic                       free_req,
    output blk_t                       free_blk,
    input  logic                       free_grant,
    output logic                       handback_valid,
    output blk_t                       handback_handle,
    output logic       [  QUOTA_W-1:0] handback_blocks
);

  pfh_drain_if drain ();
  pfh_path_if out ();

  // Connect the drain request
  assign drain.start_valid = drain_start_valid;
  assign drain_start_ready = drain.start_ready;
  assign drain.head        = drain_head;
  assign drain.tail        = drain_tail;

  // Connect the packet beats
  assign out_valid         = out.valid;
  assign out.ready         = out_ready;
  assign out_data          = out.data;
  assign out_nbytes        = out.nbytes;
  assign out_first         = out.first;
  assign out_last          = out.last;
  assign out_error         = out.error;
  assign out_meta          = out.meta;

  pfh_store_reader u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain          (drain),
      .out            (out),
      .lookup_req     (lookup_req),
      .lookup_blk     (lookup_blk),
      .lookup_grant   (lookup_grant),
      .lookup_hit     (lookup_hit),
      .set_valid      (set_valid),
      .set_blk        (set_blk),
      .read_req       (read_req),
      .read_blk       (read_blk),
      .read_grant     (read_grant),
      .read_resp      (read_resp),
      .read_data      (read_data),
      .blink_req      (blink_req),
      .blink_blk      (blink_blk),
      .blink_grant    (blink_grant),
      .blink_resp     (blink_resp),
      .blink_data     (blink_data),
      .plink_req      (plink_req),
      .plink_blk      (plink_blk),
      .plink_resp     (plink_resp),
      .plink_data     (plink_data),
      .free_req       (free_req),
      .free_blk       (free_blk),
      .free_grant     (free_grant),
      .handback_valid (handback_valid),
      .handback_handle(handback_handle),
      .handback_blocks(handback_blocks)
  );
endmodule
