// Free list proof wrapper

module pfh_free_list_formal
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 2,
    parameter int unsigned NUM_FEEDS    = 2,
    parameter int unsigned STORE_BLOCKS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SRC-1:0] alloc_req,
    input logic [NUM_FEEDS-1:0] handle_take,
    input logic [NUM_FEEDS-1:0] free_req,
    input blk_t free_blk[NUM_FEEDS],
    input logic [NUM_FEEDS-1:0] handback_valid,
    input logic [QUOTA_W-1:0] handback_blocks[NUM_FEEDS]
);

  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);
  localparam int unsigned COUNT_W = QUOTA_W + 1;

  logic [NUM_SRC-1:0] alloc_grant;
  blk_t alloc_blk;
  logic [NUM_FEEDS-1:0] handle_valid;
  blk_t handle[NUM_FEEDS];
  logic [NUM_FEEDS-1:0] free_grant;
  logic release_valid;
  blk_t release_blk;
  logic [QUOTA_W-1:0] free_blocks;

  pfh_store_free_list #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS)
  ) u_dut (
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
      .free_blocks    (free_blocks)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Track blocks held by the writers and trackers, and blocks on the list
  logic [STORE_BLOCKS-1:0] held;
  logic [STORE_BLOCKS-1:0] listed;
  logic [COUNT_W-1:0] pending[NUM_FEEDS];
  logic handout;
  blk_t handout_blk;
  logic in_flight;
  logic [NUM_FEEDS-1:0] taking;

  assign handout = u_dut.prefetch_pop;
  assign handout_blk = u_dut.prefetch_head;
  assign in_flight = |alloc_grant;
  assign taking = handle_take & handle_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      listed <= '0;
      for (int b = NUM_FEEDS; b < STORE_BLOCKS; b++) listed[b] <= 1'b1;
      for (int f = 0; f < NUM_FEEDS; f++) pending[f] <= '0;
    end else begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (free_grant[f]) held[free_blk[f][ADDR_W-1:0]] <= 1'b0;
      end
      if (|alloc_grant) held[alloc_blk[ADDR_W-1:0]] <= 1'b1;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (taking[f]) held[handle[f][ADDR_W-1:0]] <= 1'b1;
      end
      if (handout) listed[handout_blk[ADDR_W-1:0]] <= 1'b0;
      if (release_valid) listed[release_blk[ADDR_W-1:0]] <= 1'b1;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        pending[f] <= pending[f] + COUNT_W'(free_grant[f]) -
            (handback_valid[f] ? COUNT_W'(handback_blocks[f]) : '0);
      end
    end
  end

  // Readers free only held blocks of the store, each block once
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_free_env
    always_comb begin
      if (rst_n && free_req[f]) begin
        assume (32'(free_blk[f]) < STORE_BLOCKS);
        assume (held[free_blk[f][ADDR_W-1:0]]);
      end
      for (int other = 0; other < f; other++) begin
        if (rst_n && free_req[f] && free_req[other]) assume (free_blk[f] != free_blk[other]);
      end
    end
  end

  // Readers hold a request and its block until the registered grant shows
  logic [NUM_FEEDS-1:0] free_waiting;
  blk_t [NUM_FEEDS-1:0] free_before;

  always_ff @(posedge clk) begin
    free_waiting <= rst_n ? free_req & ~free_grant : '0;
    for (int f = 0; f < NUM_FEEDS; f++) free_before[f] <= free_blk[f];
  end

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_free_hold
    always_comb begin
      if (rst_n && free_waiting[f]) assume (free_req[f] && free_blk[f] == free_before[f]);
    end
  end

  // Trackers take only an offered block and hand back no more than was freed
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_tracker_env
    always_comb begin
      if (rst_n && handle_take[f]) assume (handle_valid[f]);
      if (rst_n && handback_valid[f]) begin
        assume (handback_blocks[f] != '0);
        assume (COUNT_W'(handback_blocks[f]) <= pending[f]);
      end
    end
  end

  // Take blocks only against the free count, as the feed quotas ensure. The free count still
  // holds a block on its way to a writer.
  logic [COUNT_W-1:0] asked;

  always_comb begin
    asked = COUNT_W'(|(alloc_req & ~alloc_grant)) + COUNT_W'(in_flight);
    for (int f = 0; f < NUM_FEEDS; f++) asked = asked + COUNT_W'(handle_take[f]);
    if (rst_n) assume (asked <= COUNT_W'(free_blocks));
  end

  // Count held, listed and offered blocks
  logic [COUNT_W-1:0] held_count;
  logic [COUNT_W-1:0] listed_count;
  logic [COUNT_W-1:0] offered_count;
  logic [31:0] pending_count;

  always_comb begin
    held_count   = '0;
    listed_count = '0;
    for (int b = 0; b < STORE_BLOCKS; b++) begin
      held_count   = held_count + COUNT_W'(held[b]);
      listed_count = listed_count + COUNT_W'(listed[b]);
    end
    offered_count = '0;
    pending_count = '0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      offered_count = offered_count + COUNT_W'(handle_valid[f]);
      pending_count = pending_count + 32'(pending[f]);
    end
  end

  // Hand out only listed blocks, never a held one
  a_handout_listed :
  assert property (@(posedge clk) !rst_n || !handout || listed[handout_blk[ADDR_W-1:0]]);

  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !(|alloc_grant) || !held[alloc_blk[ADDR_W-1:0]]);

  a_block_range :
  assert property (@(posedge clk) !rst_n || !handout || 32'(handout_blk) < STORE_BLOCKS);

  a_one_alloc :
  assert property (@(posedge clk) !rst_n || (alloc_grant & (alloc_grant - 1'b1)) == '0);

  // Offer as a first block only a block that nobody holds
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_handle
    a_handle_taken_free :
    assert property (@(posedge clk) !rst_n || !taking[f] || !held[handle[f][ADDR_W-1:0]]);
  end

  // List a returned block once
  a_release_unlisted :
  assert property (@(posedge clk) !rst_n || !release_valid || !listed[release_blk[ADDR_W-1:0]]);

  // Keep every block exactly once on the list, offered, on its way to a writer or held
  a_blocks_conserved :
  assert property (@(posedge clk) !rst_n ||
      32'(listed_count) + 32'(offered_count) + 32'(in_flight) + 32'(held_count) == STORE_BLOCKS);

  // Release exactly the block that the granted reader still shows, while it is held
  a_release_granted :
  assert property (@(posedge clk) !rst_n || (release_valid == |free_grant &&
      (free_grant & (free_grant - 1'b1)) == '0));

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_release
    a_release_block :
    assert property (@(posedge clk) !rst_n || !free_grant[f] ||
        (free_waiting[f] && free_before[f] == release_blk && 32'(release_blk) < STORE_BLOCKS &&
         held[release_blk[ADDR_W-1:0]] && !listed[release_blk[ADDR_W-1:0]]));
  end

  // Held plus free blocks equal the store, with freed blocks counted until their handback
  a_held_plus_free :
  assert property (@(posedge clk) !rst_n ||
      32'(held_count) + pending_count + 32'(free_blocks) == STORE_BLOCKS);

  // Place every block exactly once, the invariant that makes induction close
  localparam int unsigned RING_W = ADDR_W + 1;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_PTR_W = 2;

  logic [ADDR_W-1:0] ring_wr_ptr;
  logic [ADDR_W-1:0] ring_rd_ptr;
  logic [RING_W-1:0] ring_count;
  logic [ADDR_W:0] fresh_next;
  logic [PREFETCH_PTR_W-1:0] prefetch_wr_ptr;
  logic [PREFETCH_PTR_W-1:0] prefetch_rd_ptr;
  logic [2:0] prefetch_count;

  assign ring_wr_ptr = u_dut.ring_wr_ptr;
  assign ring_rd_ptr = u_dut.ring_rd_ptr;
  assign ring_count = u_dut.ring_count;
  assign fresh_next = u_dut.fresh_next;
  assign prefetch_wr_ptr = u_dut.u_prefetch.wr_ptr;
  assign prefetch_rd_ptr = u_dut.u_prefetch.rd_ptr;
  assign prefetch_count = u_dut.u_prefetch.count;

  logic [3:0] places[STORE_BLOCKS];
  logic [STORE_BLOCKS-1:0] on_list;
  logic stray;

  always_comb begin
    stray = 1'b0;
    for (int i = 0; i < STORE_BLOCKS; i++) begin
      if (ADDR_W'(ADDR_W'(i) - ring_rd_ptr) < ring_count &&
          32'(u_dut.u_ring.g_flops.mem[i]) >= STORE_BLOCKS)
        stray = 1'b1;
    end
    for (int j = 0; j < PREFETCH_DEPTH; j++) begin
      if (3'(PREFETCH_PTR_W'(PREFETCH_PTR_W'(j) - prefetch_rd_ptr)) < prefetch_count &&
          32'(u_dut.u_prefetch.mem[j]) >= STORE_BLOCKS)
        stray = 1'b1;
    end
    if (u_dut.ring_resp && 32'(u_dut.ring_data) >= STORE_BLOCKS) stray = 1'b1;
    if (in_flight && 32'(alloc_blk) >= STORE_BLOCKS) stray = 1'b1;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (handle_valid[f] && 32'(handle[f]) >= STORE_BLOCKS) stray = 1'b1;
    end
    for (int b = 0; b < STORE_BLOCKS; b++) begin
      places[b] = 4'(32'(fresh_next) <= b);
      for (int i = 0; i < STORE_BLOCKS; i++) begin
        if (ADDR_W'(ADDR_W'(i) - ring_rd_ptr) < ring_count &&
            u_dut.u_ring.g_flops.mem[i] == blk_t'(b))
          places[b] = places[b] + 4'd1;
      end
      if (u_dut.ring_resp && u_dut.ring_data == blk_t'(b)) places[b] = places[b] + 4'd1;
      for (int j = 0; j < PREFETCH_DEPTH; j++) begin
        if (3'(PREFETCH_PTR_W'(PREFETCH_PTR_W'(j) - prefetch_rd_ptr)) < prefetch_count &&
            u_dut.u_prefetch.mem[j] == blk_t'(b))
          places[b] = places[b] + 4'd1;
      end
      on_list[b] = places[b] != '0;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (handle_valid[f] && handle[f] == blk_t'(b)) places[b] = places[b] + 4'd1;
      end
      if (in_flight && alloc_blk == blk_t'(b)) places[b] = places[b] + 4'd1;
      if (held[b]) places[b] = places[b] + 4'd1;
    end
  end

  for (genvar b = 0; b < STORE_BLOCKS; b++) begin : g_place
    a_one_place :
    assert property (@(posedge clk) !rst_n || places[b] == 4'd1);
  end

  a_free_count :
  assert property (@(posedge clk) !rst_n ||
      32'(free_blocks) + pending_count ==
      32'(listed_count) + 32'(offered_count) + 32'(in_flight));

  a_no_stray :
  assert property (@(posedge clk) !rst_n || !stray);

  a_listed_exact :
  assert property (@(posedge clk) !rst_n || listed == on_list);

  a_ring_pointers :
  assert property (@(posedge clk) !rst_n ||
      (ADDR_W'(ring_wr_ptr - ring_rd_ptr) == ADDR_W'(ring_count) &&
       32'(ring_count) <= STORE_BLOCKS));

  a_prefetch_pointers :
  assert property (@(posedge clk) !rst_n ||
      (PREFETCH_PTR_W'(prefetch_wr_ptr - prefetch_rd_ptr) == PREFETCH_PTR_W'(prefetch_count) &&
       32'(prefetch_count) <= PREFETCH_DEPTH));

  a_fresh_range :
  assert property (@(posedge clk) !rst_n ||
      (32'(fresh_next) >= NUM_FEEDS && 32'(fresh_next) <= STORE_BLOCKS));

endmodule
