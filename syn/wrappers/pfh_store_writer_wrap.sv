// Store writer synthesis wrapper

module pfh_store_writer_wrap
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
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic       [  PATH_DW-1:0] in_data,
    input  logic       [PATH_NB_W-1:0] in_nbytes,
    input  logic                       in_first,
    input  logic                       in_last,
    input  logic                       in_error,
    input  path_meta_t                 in_meta,
    output logic                       alloc_req,
    input  logic                       alloc_grant,
    input  blk_t                       alloc_blk,
    output logic                       write_req,
    output blk_t                       write_blk,
    output logic       [ BLOCK_DW-1:0] write_data,
    input  logic                       write_grant,
    output logic                       link_req,
    output blk_t                       link_from,
    output blk_t                       link_to,
    input  logic                       link_grant,
    output logic                       mark_req,
    output blk_t                       mark_blk,
    input  logic                       mark_grant
);

  pfh_path_if in ();

  // Connect the packet beats
  assign in.valid  = in_valid;
  assign in_ready  = in.ready;
  assign in.data   = in_data;
  assign in.nbytes = in_nbytes;
  assign in.first  = in_first;
  assign in.last   = in_last;
  assign in.error  = in_error;
  assign in.meta   = in_meta;

  pfh_store_writer u_writer (
      .clk        (clk),
      .rst_n      (rst_n),
      .in         (in),
      .alloc_req  (alloc_req),
      .alloc_grant(alloc_grant),
      .alloc_blk  (alloc_blk),
      .write_req  (write_req),
      .write_blk  (write_blk),
      .write_data (write_data),
      .write_grant(write_grant),
      .link_req   (link_req),
      .link_from  (link_from),
      .link_to    (link_to),
      .link_grant (link_grant),
      .mark_req   (mark_req),
      .mark_blk   (mark_blk),
      .mark_grant (mark_grant)
  );
endmodule
