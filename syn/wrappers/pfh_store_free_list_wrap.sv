// Store free list synthesis wrapper

module pfh_store_free_list_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned STORE_KIB   = 256,

    localparam int unsigned NUM_SRC      = NUM_LINES + 1,
    localparam int unsigned STORE_BLOCKS = STORE_KIB * 1024 / BLOCK_BYTES
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [  NUM_SRC-1:0]              alloc_req,
    output logic [  NUM_SRC-1:0]              alloc_grant,
    output blk_t                              alloc_blk,
    output logic [NUM_FEEDS-1:0]              handle_valid,
    output blk_t [NUM_FEEDS-1:0]              handle,
    input  logic [NUM_FEEDS-1:0]              handle_take,
    input  logic [NUM_FEEDS-1:0]              free_req,
    input  blk_t [NUM_FEEDS-1:0]              free_blk,
    output logic [NUM_FEEDS-1:0]              free_grant,
    output logic                              release_valid,
    output blk_t                              release_blk,
    input  logic [NUM_FEEDS-1:0]              handback_valid,
    input  logic [NUM_FEEDS-1:0][QUOTA_W-1:0] handback_blocks,
    output logic [  QUOTA_W-1:0]              free_blocks
);

  blk_t               handle_array         [NUM_FEEDS];
  blk_t               free_blk_array       [NUM_FEEDS];
  logic [QUOTA_W-1:0] handback_blocks_array[NUM_FEEDS];

  // Unpack the feed ports
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign handle[feed]                = handle_array[feed];
    assign free_blk_array[feed]        = free_blk[feed];
    assign handback_blocks_array[feed] = handback_blocks[feed];
  end

  pfh_store_free_list #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS)
  ) u_free_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_req      (alloc_req),
      .alloc_grant    (alloc_grant),
      .alloc_blk      (alloc_blk),
      .handle_valid   (handle_valid),
      .handle         (handle_array),
      .handle_take    (handle_take),
      .free_req       (free_req),
      .free_blk       (free_blk_array),
      .free_grant     (free_grant),
      .release_valid  (release_valid),
      .release_blk    (release_blk),
      .handback_valid (handback_valid),
      .handback_blocks(handback_blocks_array),
      .free_blocks    (free_blocks)
  );
endmodule
