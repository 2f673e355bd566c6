// Reorder store

module pfh_reorder_store
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 9,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned STORE_BLOCKS = 4096,
    parameter int unsigned STORE_BANKS  = 4
) (
    input logic                  clk,
    input logic                  rst_n,
          pfh_path_if.dst        wr        [  NUM_SRC],
          pfh_store_ctl_if.store ctl       [NUM_FEEDS],
          pfh_drain_if.store     drain     [NUM_FEEDS],
          pfh_path_if.src        drain_data[NUM_FEEDS],
          pfh_status_if.store    status
);

  localparam int unsigned BLOCK_DW = BLOCK_BYTES * 8;
  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);
  localparam int unsigned SRC_IDX_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;

  // Geometry the bank and ring addressing relies on
  if ((STORE_BLOCKS & (STORE_BLOCKS - 1)) != 0 || STORE_BLOCKS > (1 << BLK_W) ||
      STORE_BANKS < 2 || (STORE_BANKS & (STORE_BANKS - 1)) != 0 ||
      STORE_BLOCKS <= STORE_BANKS) begin : g_bad_geometry
    $error("pfh_reorder_store: unsupported STORE_BLOCKS or STORE_BANKS");
  end

  // Writer requests
  logic [  NUM_SRC-1:0] alloc_req;
  logic [  NUM_SRC-1:0] alloc_grant;
  blk_t                 alloc_blk;
  logic [  NUM_SRC-1:0] write_req;
  blk_t                 write_blk      [  NUM_SRC];
  logic [ BLOCK_DW-1:0] write_data     [  NUM_SRC];
  logic [  NUM_SRC-1:0] write_grant;
  logic [  NUM_SRC-1:0] blink_wr_req;
  blk_t                 blink_wr_from  [  NUM_SRC];
  blk_t                 blink_wr_to    [  NUM_SRC];
  logic [  NUM_SRC-1:0] blink_wr_grant;
  logic [  NUM_SRC-1:0] mark_req;
  blk_t                 mark_blk       [  NUM_SRC];
  logic [  NUM_SRC-1:0] mark_grant;

  // Reader requests
  logic [NUM_FEEDS-1:0] lookup_req;
  blk_t                 lookup_blk     [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] lookup_grant;
  logic                 lookup_hit;
  logic                 set_valid;
  blk_t                 set_blk;
  logic [NUM_FEEDS-1:0] read_req;
  blk_t                 read_blk       [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] read_grant;
  logic [NUM_FEEDS-1:0] read_resp;
  logic [ BLOCK_DW-1:0] read_data      [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] blink_rd_req;
  blk_t                 blink_rd_blk   [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] blink_rd_grant;
  logic [NUM_FEEDS-1:0] blink_rd_resp;
  blk_t                 blink_rd_data;
  logic [NUM_FEEDS-1:0] plink_rd_req;
  blk_t                 plink_rd_blk   [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] plink_rd_resp;
  blk_t                 plink_rd_data  [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] free_req;
  blk_t                 free_blk       [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] free_grant;
  logic [NUM_FEEDS-1:0] handback_valid;
  logic [  QUOTA_W-1:0] handback_blocks[NUM_FEEDS];

  // Tracker control
  logic [NUM_FEEDS-1:0] handle_valid;
  blk_t                 handle         [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] handle_take;
  logic [NUM_FEEDS-1:0] plink_wr_valid;
  blk_t                 plink_wr_from  [NUM_FEEDS];
  blk_t                 plink_wr_to    [NUM_FEEDS];
  logic                 release_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // A block number has spare high bits in a store smaller than the block field.
  blk_t                 release_blk;
  /* verilator lint_on UNUSEDSIGNAL */

  // Store writers
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_writer
    pfh_store_writer u_writer (
        .clk        (clk),
        .rst_n      (rst_n),
        .in         (wr[s]),
        .alloc_req  (alloc_req[s]),
        .alloc_grant(alloc_grant[s]),
        .alloc_blk  (alloc_blk),
        .write_req  (write_req[s]),
        .write_blk  (write_blk[s]),
        .write_data (write_data[s]),
        .write_grant(write_grant[s]),
        .link_req   (blink_wr_req[s]),
        .link_from  (blink_wr_from[s]),
        .link_to    (blink_wr_to[s]),
        .link_grant (blink_wr_grant[s]),
        .mark_req   (mark_req[s]),
        .mark_blk   (mark_blk[s]),
        .mark_grant (mark_grant[s])
    );
  end

  // Drain readers and tracker control
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_reader
    pfh_store_reader u_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .drain          (drain[f]),
        .out            (drain_data[f]),
        .lookup_req     (lookup_req[f]),
        .lookup_blk     (lookup_blk[f]),
        .lookup_grant   (lookup_grant[f]),
        .lookup_hit     (lookup_hit),
        .set_valid      (set_valid),
        .set_blk        (set_blk),
        .read_req       (read_req[f]),
        .read_blk       (read_blk[f]),
        .read_grant     (read_grant[f]),
        .read_resp      (read_resp[f]),
        .read_data      (read_data[f]),
        .blink_req      (blink_rd_req[f]),
        .blink_blk      (blink_rd_blk[f]),
        .blink_grant    (blink_rd_grant[f]),
        .blink_resp     (blink_rd_resp[f]),
        .blink_data     (blink_rd_data),
        .plink_req      (plink_rd_req[f]),
        .plink_blk      (plink_rd_blk[f]),
        .plink_resp     (plink_rd_resp[f]),
        .plink_data     (plink_rd_data[f]),
        .free_req       (free_req[f]),
        .free_blk       (free_blk[f]),
        .free_grant     (free_grant[f]),
        .handback_valid (handback_valid[f]),
        .handback_handle(ctl[f].handback_handle),
        .handback_blocks(handback_blocks[f])
    );

    assign ctl[f].handback_valid = handback_valid[f];
    assign ctl[f].handback_blocks = handback_blocks[f];

    assign ctl[f].handle_valid = rst_n && handle_valid[f];
    assign ctl[f].handle = handle[f];
    assign handle_take[f] = ctl[f].handle_take;
    assign plink_wr_valid[f] = rst_n && ctl[f].link_valid;
    assign plink_wr_from[f] = ctl[f].link_from;
    assign plink_wr_to[f] = ctl[f].link_to;
  end

  // Data banks
  pfh_store_banks #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS),
      .STORE_BANKS (STORE_BANKS)
  ) u_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_req  (write_req),
      .write_blk  (write_blk),
      .write_data (write_data),
      .write_grant(write_grant),
      .read_req   (read_req),
      .read_blk   (read_blk),
      .read_grant (read_grant),
      .read_resp  (read_resp),
      .read_data  (read_data)
  );

  // Block and packet links
  pfh_store_links #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS)
  ) u_links (
      .clk           (clk),
      .rst_n         (rst_n),
      .blink_wr_req  (blink_wr_req),
      .blink_wr_from (blink_wr_from),
      .blink_wr_to   (blink_wr_to),
      .blink_wr_grant(blink_wr_grant),
      .blink_rd_req  (blink_rd_req),
      .blink_rd_blk  (blink_rd_blk),
      .blink_rd_grant(blink_rd_grant),
      .blink_rd_resp (blink_rd_resp),
      .blink_rd_data (blink_rd_data),
      .plink_wr_valid(plink_wr_valid),
      .plink_wr_from (plink_wr_from),
      .plink_wr_to   (plink_wr_to),
      .plink_rd_req  (plink_rd_req),
      .plink_rd_blk  (plink_rd_blk),
      .plink_rd_resp (plink_rd_resp),
      .plink_rd_data (plink_rd_data)
  );

  // Free list and first blocks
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
      .handle         (handle),
      .handle_take    (handle_take),
      .free_req       (free_req),
      .free_blk       (free_blk),
      .free_grant     (free_grant),
      .release_valid  (release_valid),
      .release_blk    (release_blk),
      .handback_valid (handback_valid),
      .handback_blocks(handback_blocks),
      .free_blocks    (status.free_blocks)
  );

  // Set completion marks one packet a cycle
  logic [SRC_IDX_W-1:0] mark_index;
  logic                 mark_valid;

  pfh_rr_arb #(
      .N(NUM_SRC)
  ) u_mark_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (mark_req),
      .advance    (1'b1),
      .grant      (mark_grant),
      .grant_index(mark_index),
      .grant_valid(mark_valid)
  );

  assign set_valid = mark_valid;
  assign set_blk   = mark_blk[mark_index];

  // Completion marks in flops, cleared as the freed block enters the ring. A released block
  // passes the ring and the prefetch queue before it is handed out again, so the clear is early
  // enough.
  logic [STORE_BLOCKS-1:0] complete;
  logic [ADDR_W-1:0] set_addr;
  logic [ADDR_W-1:0] clear_addr;

  assign set_addr   = set_blk[ADDR_W-1:0];
  assign clear_addr = release_blk[ADDR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete <= '0;
    end else begin
      if (release_valid) complete[clear_addr] <= 1'b0;
      if (mark_valid) complete[set_addr] <= 1'b1;
    end
  end

  // Look up one reader's mark a cycle, with this cycle's set applied
  logic [FEED_IDX_W-1:0] lookup_index;
  logic [    ADDR_W-1:0] lookup_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // The one-hot grant goes to the readers instead.
  logic                  lookup_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  pfh_rr_arb #(
      .N(NUM_FEEDS)
  ) u_lookup_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lookup_req),
      .advance    (1'b1),
      .grant      (lookup_grant),
      .grant_index(lookup_index),
      .grant_valid(lookup_valid)
  );

  assign lookup_addr = lookup_blk[lookup_index][ADDR_W-1:0];
  assign lookup_hit  = complete[lookup_addr] || (mark_valid && set_addr == lookup_addr);

endmodule
