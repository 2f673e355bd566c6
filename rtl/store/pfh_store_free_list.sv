// Reorder store free list

module pfh_store_free_list
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 9,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned STORE_BLOCKS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Block requests of the store writers
    input  logic [NUM_SRC-1:0] alloc_req,
    output logic [NUM_SRC-1:0] alloc_grant,
    output blk_t               alloc_blk,

    // First blocks offered to the trackers
    output logic [NUM_FEEDS-1:0] handle_valid,
    output blk_t                 handle      [NUM_FEEDS],
    input  logic [NUM_FEEDS-1:0] handle_take,

    // Blocks returned by the drain readers
    input  logic [NUM_FEEDS-1:0] free_req,
    input  blk_t                 free_blk  [NUM_FEEDS],
    output logic [NUM_FEEDS-1:0] free_grant,

    // Block returned this cycle
    output logic release_valid,
    output blk_t release_blk,

    // Packets handed back to the trackers
    input logic [NUM_FEEDS-1:0] handback_valid,
    input logic [  QUOTA_W-1:0] handback_blocks[NUM_FEEDS],

    output logic [QUOTA_W-1:0] free_blocks
);

  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);
  localparam int unsigned USERS = NUM_SRC + NUM_FEEDS;
  localparam int unsigned USER_W = $clog2(USERS);
  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);

  // Never-used blocks, handed out first
  logic [          ADDR_W:0] fresh_next;
  logic                      fresh_avail;

  // Recycled blocks in a ring
  logic [        ADDR_W-1:0] ring_wr_ptr;
  logic [        ADDR_W-1:0] ring_rd_ptr;
  logic [          ADDR_W:0] ring_count;
  logic                      ring_read;
  logic                      ring_resp;
  blk_t                      ring_data;
  logic                      ring_push;

  // Blocks ready to hand out
  logic                      prefetch_push;
  blk_t                      prefetch_in;
  logic                      prefetch_ready;
  logic                      prefetch_valid;
  blk_t                      prefetch_head;
  logic                      prefetch_pop;
  logic [PREFETCH_CNT_W-1:0] prefetch_count;

  // Hand out fresh blocks until the counter runs out, then refill from the ring
  assign fresh_avail = fresh_next != (ADDR_W + 1)'(STORE_BLOCKS);
  assign ring_read = !fresh_avail && (ring_count != '0) &&
      (32'(prefetch_count) + 32'(ring_resp) < PREFETCH_DEPTH);
  assign prefetch_push = ring_resp || (fresh_avail && prefetch_ready);
  assign prefetch_in = ring_resp ? ring_data : blk_t'(fresh_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_next  <= (ADDR_W + 1)'(NUM_FEEDS);
      ring_wr_ptr <= '0;
      ring_rd_ptr <= '0;
      ring_count  <= '0;
      ring_resp   <= 1'b0;
    end else begin
      if (!ring_resp && fresh_avail && prefetch_ready) fresh_next <= fresh_next + 1'b1;
      if (ring_push) ring_wr_ptr <= ring_wr_ptr + 1'b1;
      if (ring_read) ring_rd_ptr <= ring_rd_ptr + 1'b1;
      ring_count <= ring_count + (ADDR_W + 1)'(ring_push) - (ADDR_W + 1)'(ring_read);
      ring_resp  <= ring_read;
    end
  end

  pfh_fifo #(
      .WIDTH($bits(blk_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prefetch_push),
      .in_ready (prefetch_ready),
      .in_data  (prefetch_in),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data (prefetch_head),
      .count    (prefetch_count)
  );

  // Serve writers and handle refills in turn, one block a cycle. A writer's grant and block are
  // registered, so the writer still asks in the cycle its grant shows and is passed over then.
  logic [ USERS-1:0] user_req;
  logic [ USERS-1:0] user_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // The one-hot grant is used instead.
  logic [USER_W-1:0] user_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              user_valid;

  assign user_req = prefetch_valid ? {~handle_valid, alloc_req & ~alloc_grant} : '0;
  assign prefetch_pop = user_valid;

  pfh_rr_arb #(
      .N(USERS)
  ) u_alloc_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (user_req),
      .advance    (1'b1),
      .grant      (user_grant),
      .grant_index(user_index),
      .grant_valid(user_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_grant <= '0;
      alloc_blk   <= '0;
    end else begin
      alloc_grant <= user_grant[NUM_SRC-1:0];
      if (user_valid) alloc_blk <= prefetch_head;
    end
  end

  // Keep one first block per feed, the reset value needs no sweep
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_handle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        handle_valid[f] <= 1'b1;
        handle[f]       <= blk_t'(f);
      end else if (user_grant[NUM_SRC+f]) begin
        handle_valid[f] <= 1'b1;
        handle[f]       <= prefetch_head;
      end else if (handle_take[f]) begin
        handle_valid[f] <= 1'b0;
      end
    end
  end

  // Return freed blocks to the ring, one a cycle. The grant and the block are registered as for
  // the writers, and the ring takes the block from the register.
  logic [ NUM_FEEDS-1:0] free_pick;
  logic [FEED_IDX_W-1:0] free_index;
  logic                  free_valid;

  pfh_rr_arb #(
      .N(NUM_FEEDS)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (free_req & ~free_grant),
      .advance    (1'b1),
      .grant      (free_pick),
      .grant_index(free_index),
      .grant_valid(free_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_grant    <= '0;
      release_valid <= 1'b0;
      release_blk   <= '0;
    end else begin
      free_grant    <= free_pick;
      release_valid <= free_valid;
      if (free_valid) release_blk <= free_blk[free_index];
    end
  end

  assign ring_push = release_valid;

  pfh_ram_1r1w #(
      .WIDTH(BLK_W),
      .DEPTH(STORE_BLOCKS)
  ) u_ring (
      .clk    (clk),
      .wr_en  (ring_push),
      .wr_addr(ring_wr_ptr),
      .wr_data(release_blk),
      .rd_en  (ring_read),
      .rd_addr(ring_rd_ptr),
      .rd_data(ring_data)
  );

  // Count free blocks as the trackers see them. An untaken first block counts as free, and the
  // blocks of a packet return with its handback, not as the ring takes them back.
  localparam int unsigned TAKE_W = $clog2(NUM_FEEDS + 1);

  logic [QUOTA_W-1:0] returned;
  logic [QUOTA_W-1:0] base;
  logic [ TAKE_W-1:0] take_count;
  logic [QUOTA_W-1:0] after_takes[NUM_FEEDS+1];

  always_comb begin
    returned = '0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (handback_valid[f]) returned = returned + handback_blocks[f];
    end
  end

  assign base = free_blocks + returned - QUOTA_W'(|alloc_grant);

  // Subtract the takes last, from counts ready before the take ports settle, so the tracker's
  // take reaches the counter through a count and a select only
  always_comb begin
    take_count = '0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      take_count = take_count + TAKE_W'(handle_take[f] && handle_valid[f]);
    end
    for (int k = 0; k <= NUM_FEEDS; k++) begin
      after_takes[k] = base - QUOTA_W'(k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_blocks <= QUOTA_W'(STORE_BLOCKS);
    end else begin
      free_blocks <= after_takes[take_count];
    end
  end

endmodule
