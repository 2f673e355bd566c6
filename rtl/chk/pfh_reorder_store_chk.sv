// Reorder store checker

module pfh_reorder_store_chk
  import pfh_pkg::*;
#(
    parameter  int unsigned NUM_SRC      = 9,
    parameter  int unsigned NUM_FEEDS    = 4,
    parameter  int unsigned STORE_BLOCKS = 4096,
    localparam int unsigned ADDR_W       = $clog2(STORE_BLOCKS)
) (
    input logic clk,
    input logic rst_n,

    // Unit ports
    pfh_path_if.dst        wr        [  NUM_SRC],
    pfh_drain_if.store     drain     [NUM_FEEDS],
    pfh_path_if.src        drain_data[NUM_FEEDS],
    pfh_store_ctl_if.store ctl       [NUM_FEEDS],

    // First blocks and links
    input logic [NUM_FEEDS-1:0] handle_valid,
    input blk_t handle[NUM_FEEDS],
    input logic [NUM_FEEDS-1:0] handle_take,
    input logic [NUM_FEEDS-1:0] plink_wr_valid,

    // Free list
    input logic [NUM_FEEDS-1:0] free_req,
    input logic [NUM_FEEDS-1:0] free_grant,
    input blk_t free_blk[NUM_FEEDS],
    input logic [NUM_SRC-1:0] alloc_req,
    input logic [NUM_SRC-1:0] alloc_grant,
    input logic [NUM_SRC-1:0] write_req,
    input blk_t write_blk[NUM_SRC],
    input logic [NUM_SRC-1:0] write_grant,
    input blk_t alloc_blk,
    input logic release_valid,
    input blk_t release_blk,
    input logic [ADDR_W:0] fresh_next,
    input logic [ADDR_W:0] ring_count,
    input logic prefetch_valid,
    input logic [QUOTA_W:0] prefetch_count,
    input logic ring_resp,
    input logic handout,
    input blk_t handout_blk,
    input logic [QUOTA_W-1:0] free_blocks,

    // Block reads and completion marks
    input logic [NUM_FEEDS-1:0] read_grant,
    input blk_t read_blk[NUM_FEEDS],
    input logic [STORE_BLOCKS-1:0] complete
);

  // Collect the handbacks of every feed
  logic [NUM_FEEDS-1:0] back_valid;
  blk_t back_handle[NUM_FEEDS];
  logic [QUOTA_W:0] handed_back[NUM_FEEDS];

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_handed_back
    assign back_valid[f]  = ctl[f].handback_valid;
    assign back_handle[f] = ctl[f].handback_handle;
    assign handed_back[f] = ctl[f].handback_valid ? (QUOTA_W + 1)'(ctl[f].handback_blocks) : '0;
  end

  // Count held blocks from the port events, a packet's blocks until its handback
  logic [QUOTA_W:0] held;
  logic [QUOTA_W:0] held_next;

  always_comb begin
    held_next = held + (QUOTA_W + 1)'(|alloc_grant);
    for (int f = 0; f < NUM_FEEDS; f++) begin
      held_next = held_next + (QUOTA_W + 1)'(handle_take[f] && handle_valid[f]) - handed_back[f];
    end
  end

  // A block handed out to a writer travels for one cycle with its registered grant
  logic in_flight;

  assign in_flight = |alloc_grant;

  // Count blocks in use from allocation to release
  logic [QUOTA_W:0] used;
  logic [QUOTA_W:0] used_next;
  logic [STORE_BLOCKS-1:0] owned;

  always_comb begin
    used_next = used + (QUOTA_W + 1)'(|alloc_grant) - (QUOTA_W + 1)'(release_valid);
    for (int f = 0; f < NUM_FEEDS; f++) begin
      used_next = used_next + (QUOTA_W + 1)'(handle_take[f] && handle_valid[f]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      used  <= '0;
      owned <= '0;
    end else begin
      held <= held_next;
      used <= used_next;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (handle_take[f] && handle_valid[f]) owned[handle[f][ADDR_W-1:0]] <= 1'b1;
      end
      if (|alloc_grant) owned[alloc_blk[ADDR_W-1:0]] <= 1'b1;
      if (release_valid) owned[release_blk[ADDR_W-1:0]] <= 1'b0;
    end
  end

  // Mark first blocks from their take to their handback
  logic [STORE_BLOCKS-1:0] awaiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaiting <= '0;
    end else begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (back_valid[f]) awaiting[back_handle[f][ADDR_W-1:0]] <= 1'b0;
      end
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (handle_take[f] && handle_valid[f]) awaiting[handle[f][ADDR_W-1:0]] <= 1'b1;
      end
    end
  end

  // Read a first block only once its packet is marked whole
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_read_whole
    a_first_read_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_grant[f] && awaiting[read_blk[f][ADDR_W-1:0]] |-> complete[read_blk[f][ADDR_W-1:0]]);
  end

  // Held plus free blocks equal the store
  a_held_plus_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held) + 32'(free_blocks) == STORE_BLOCKS);

  // Every block is in use, offered, queued for allocation or never used
  logic [QUOTA_W:0] offered_count;

  always_comb begin
    offered_count = '0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      offered_count = offered_count + (QUOTA_W + 1)'(handle_valid[f]);
    end
  end

  a_blocks_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(used) + 32'(offered_count) + 32'(ring_count) + 32'(ring_resp) + 32'(prefetch_count) +
      32'(in_flight) + STORE_BLOCKS - 32'(fresh_next) == STORE_BLOCKS);

  // Track the blocks on the free list from the port events
  logic [STORE_BLOCKS-1:0] listed;
  logic [QUOTA_W:0] listed_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed <= '0;
      for (int b = NUM_FEEDS; b < STORE_BLOCKS; b++) listed[b] <= 1'b1;
      listed_count <= (QUOTA_W + 1)'(STORE_BLOCKS - NUM_FEEDS);
    end else begin
      if (handout) listed[handout_blk[ADDR_W-1:0]] <= 1'b0;
      if (release_valid) listed[release_blk[ADDR_W-1:0]] <= 1'b1;
      listed_count <= listed_count - (QUOTA_W + 1)'(handout) + (QUOTA_W + 1)'(release_valid);
    end
  end

  // Hand out only listed blocks and list a returned block once
  a_handout_listed :
  assert property (@(posedge clk) disable iff (!rst_n) handout |-> listed[handout_blk[ADDR_W-1:0]]);

  a_release_unlisted :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> !listed[release_blk[ADDR_W-1:0]]);

  // Every block is listed, offered or in use
  a_list_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(listed_count) + 32'(offered_count) + 32'(used) + 32'(in_flight) == STORE_BLOCKS);

  // A block is handed out only while free and returned only while held
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      |alloc_grant |-> !owned[alloc_blk[ADDR_W-1:0]]);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> owned[release_blk[ADDR_W-1:0]]);

  a_block_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(alloc_blk) < STORE_BLOCKS && (!handout || 32'(handout_blk) < STORE_BLOCKS) &&
      (!release_valid || 32'(release_blk) < STORE_BLOCKS));

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_grant));

  // The quotas keep the free list from running dry for a writer that waits for a block
  a_never_dry :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(alloc_req & ~alloc_grant) |-> (32'(fresh_next) != STORE_BLOCKS) || ring_count != '0 ||
      prefetch_valid || ring_resp);

  // Registered grants answer a request of the cycle before, which still stands with its block
  logic [NUM_SRC-1:0] alloc_waiting;
  logic [NUM_SRC-1:0] write_waiting;
  blk_t write_blk_before[NUM_SRC];
  logic [NUM_FEEDS-1:0] free_waiting;
  blk_t free_blk_before[NUM_FEEDS];

  always_ff @(posedge clk) begin
    alloc_waiting    <= rst_n ? alloc_req & ~alloc_grant : '0;
    write_waiting    <= rst_n ? write_req & ~write_grant : '0;
    free_waiting     <= rst_n ? free_req & ~free_grant : '0;
    write_blk_before <= write_blk;
    free_blk_before  <= free_blk;
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_grant_src
    a_alloc_grant_asked :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_grant[s] |-> alloc_waiting[s]);

    a_write_grant_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_grant[s] |-> write_waiting[s] && write_req[s] && write_blk[s] == write_blk_before[s]);
  end

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_grant_feed
    a_free_grant_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_grant[f] |-> free_waiting[f] && free_req[f] && free_blk[f] == free_blk_before[f] &&
        release_valid && release_blk == free_blk[f]);
  end

  // Blocks released but not yet handed back, per feed
  logic [QUOTA_W:0] pending[NUM_FEEDS];
  logic [31:0] pending_count;

  always_comb begin
    pending_count = '0;
    for (int f = 0; f < NUM_FEEDS; f++) pending_count = pending_count + 32'(pending[f]);
  end

  // The free count follows the list, less what waits for its handback
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_blocks) + pending_count ==
      32'(listed_count) + 32'(offered_count) + 32'(in_flight));

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    blk_t offered;

    assign offered = handle[f];

    a_handle_taken_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        handle_take[f] && handle_valid[f] |-> !owned[offered[ADDR_W-1:0]]);

    // A first block is not taken again before its packet is handed back
    a_handle_not_awaiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        handle_take[f] && handle_valid[f] |-> !awaiting[offered[ADDR_W-1:0]]);

    // The tracker takes a first block only while one is offered
    a_take_offered :
    assert property (@(posedge clk) disable iff (!rst_n) handle_take[f] |-> handle_valid[f]);

    // Hold the offered block until it is taken. History is kept only from cycles out of reset,
    // because internal signals need not be low during reset.
    logic offer_held;
    blk_t offered_before;

    always_ff @(posedge clk) begin
      offer_held     <= rst_n && handle_valid[f] && !handle_take[f];
      offered_before <= offered;
    end

    a_handle_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_held |-> handle_valid[f] && offered == offered_before);

    // A packet link stays inside the store
    a_link_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        plink_wr_valid[f] |-> 32'(ctl[f].link_from) < STORE_BLOCKS &&
        32'(ctl[f].link_to) < STORE_BLOCKS);

    // A packet is handed back only after its blocks are back on the free list
    logic [QUOTA_W:0] released;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        released <= '0;
      end else begin
        released <= released + (QUOTA_W + 1)'(free_grant[f]) - handed_back[f];
      end
    end

    a_handback_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[f].handback_valid |-> handed_back[f] <= released);

    assign pending[f] = released;

    // Hold requests and beats until taken
    logic start_held;
    blk_t head_before;
    blk_t tail_before;
    logic out_held;
    logic [PATH_DW-1:0] data_before;
    logic first_before;
    logic last_before;
    path_meta_t meta_before;

    always_ff @(posedge clk) begin
      start_held   <= rst_n && drain[f].start_valid && !drain[f].start_ready;
      head_before  <= drain[f].head;
      tail_before  <= drain[f].tail;
      out_held     <= rst_n && drain_data[f].valid && !drain_data[f].ready;
      data_before  <= drain_data[f].data;
      first_before <= drain_data[f].first;
      last_before  <= drain_data[f].last;
      meta_before  <= drain_data[f].meta;
    end

    a_start_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_held |-> drain[f].start_valid && drain[f].head == head_before &&
        drain[f].tail == tail_before);

    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_held |-> drain_data[f].valid && drain_data[f].data == data_before &&
        drain_data[f].first == first_before && drain_data[f].last == last_before &&
        drain_data[f].meta == meta_before);

    a_handback_blocks :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl[f].handback_valid |-> ctl[f].handback_blocks != '0);

    // Beats of a drained packet run from first to last
    logic in_packet;

    always_ff @(posedge clk) begin
      if (!rst_n) in_packet <= 1'b0;
      else if (drain_data[f].valid && drain_data[f].ready) in_packet <= !drain_data[f].last;
    end

    a_out_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_data[f].valid |-> drain_data[f].first == !in_packet);
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    // Hold a beat until taken
    logic held_beat;
    logic [PATH_DW-1:0] data_before;
    logic first_before;
    logic last_before;
    path_meta_t meta_before;

    always_ff @(posedge clk) begin
      held_beat    <= rst_n && wr[s].valid && !wr[s].ready;
      data_before  <= wr[s].data;
      first_before <= wr[s].first;
      last_before  <= wr[s].last;
      meta_before  <= wr[s].meta;
    end

    a_wr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_beat |-> wr[s].valid && wr[s].data == data_before && wr[s].first == first_before &&
        wr[s].last == last_before && wr[s].meta == meta_before);

    // A stored packet never carries the frame-error flag
    a_wr_no_error :
    assert property (@(posedge clk) disable iff (!rst_n) wr[s].valid |-> !wr[s].error);

    // Beats are full except the last, and their number follows the payload length
    len_t beats;
    len_t expected;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beats    <= '0;
        expected <= '0;
      end else if (wr[s].valid && wr[s].ready) begin
        beats <= wr[s].last ? '0 : (wr[s].first ? len_t'(1) : beats + 1'b1);
        if (wr[s].first)
          expected <= (wr[s].meta.pay_len + len_t'(PATH_BYTES - 1)) >> $clog2(PATH_BYTES);
      end
    end

    a_wr_full_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[s].valid && !wr[s].last |-> wr[s].nbytes == PATH_NB_W'(PATH_BYTES));

    a_wr_beat_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[s].valid && wr[s].last && !wr[s].first |-> beats + 1'b1 == expected);

    a_wr_single_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[s].valid && wr[s].last && wr[s].first |-> wr[s].meta.pay_len <= len_t'(PATH_BYTES));
  end

  // Follow every block to the packet it belongs to, by the packet's first block
  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;

  blk_t                  writing     [     NUM_SRC];
  logic [    ADDR_W-1:0] packet_of   [STORE_BLOCKS];
  logic [FEED_IDX_W-1:0] feed_of     [STORE_BLOCKS];
  logic [     QUOTA_W:0] allocated_of[STORE_BLOCKS];
  logic [     QUOTA_W:0] freed_of    [STORE_BLOCKS];

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_writing
    always_ff @(posedge clk) begin
      if (!rst_n) writing[s] <= '0;
      else if (wr[s].valid && wr[s].ready && wr[s].first) writing[s] <= wr[s].meta.handle;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (free_grant[f]) begin
          freed_of[packet_of[free_blk[f][ADDR_W-1:0]]] <=
              freed_of[packet_of[free_blk[f][ADDR_W-1:0]]] + 1'b1;
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (alloc_grant[s]) begin
          packet_of[alloc_blk[ADDR_W-1:0]] <= writing[s][ADDR_W-1:0];
          allocated_of[writing[s][ADDR_W-1:0]] <= allocated_of[writing[s][ADDR_W-1:0]] + 1'b1;
        end
      end
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (handle_take[f] && handle_valid[f]) begin
          packet_of[handle[f][ADDR_W-1:0]] <= handle[f][ADDR_W-1:0];
          feed_of[handle[f][ADDR_W-1:0]] <= FEED_IDX_W'(f);
          allocated_of[handle[f][ADDR_W-1:0]] <= (QUOTA_W + 1)'(1);
          freed_of[handle[f][ADDR_W-1:0]] <= '0;
        end
      end
    end
  end

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_links
    logic [    ADDR_W-1:0] freed_packet;
    logic [FEED_IDX_W-1:0] freed_feed;
    logic [    ADDR_W-1:0] back;
    logic [     QUOTA_W:0] back_allocated;
    logic [     QUOTA_W:0] back_freed;
    logic [FEED_IDX_W-1:0] back_feed;

    always_comb begin
      freed_packet = packet_of[free_blk[f][ADDR_W-1:0]];
      freed_feed = feed_of[freed_packet];
      back = back_handle[f][ADDR_W-1:0];
      back_allocated = allocated_of[back];
      back_freed = freed_of[back];
      back_feed = feed_of[back];
    end

    // Offer as a first block only a block that no packet holds
    a_handle_unheld :
    assert property (@(posedge clk) disable iff (!rst_n)
        handle_valid[f] |-> !owned[handle[f][ADDR_W-1:0]]);

    // Free only a held block of a packet that this feed holds, so each block comes back once
    a_free_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_grant[f] |-> 32'(free_blk[f]) < STORE_BLOCKS && owned[free_blk[f][ADDR_W-1:0]]);

    a_free_own_feed :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_grant[f] |-> awaiting[freed_packet] && freed_feed == FEED_IDX_W'(f));

    // Hand a packet back once every block it was given is free, with that count
    a_handback_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        back_valid[f] |-> awaiting[back] && back_feed == FEED_IDX_W'(f) &&
        back_freed == back_allocated &&
        (QUOTA_W + 1)'(ctl[f].handback_blocks) == back_allocated);
  end

endmodule

bind pfh_reorder_store pfh_reorder_store_chk #(
    .NUM_SRC     (NUM_SRC),
    .NUM_FEEDS   (NUM_FEEDS),
    .STORE_BLOCKS(STORE_BLOCKS)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr            (wr),
    .drain         (drain),
    .drain_data    (drain_data),
    .ctl           (ctl),
    .handle_valid  (handle_valid),
    .handle        (handle),
    .handle_take   (handle_take),
    .plink_wr_valid(plink_wr_valid),
    .free_req      (free_req),
    .free_grant    (free_grant),
    .free_blk      (free_blk),
    .alloc_req     (alloc_req),
    .alloc_grant   (alloc_grant),
    .write_req     (write_req),
    .write_blk     (write_blk),
    .write_grant   (write_grant),
    .alloc_blk     (alloc_blk),
    .release_valid (release_valid),
    .release_blk   (release_blk),
    .fresh_next    (u_free_list.fresh_next),
    .ring_count    (u_free_list.ring_count),
    .prefetch_valid(u_free_list.prefetch_valid),
    .prefetch_count((QUOTA_W + 1)'(u_free_list.prefetch_count)),
    .ring_resp     (u_free_list.ring_resp),
    .handout       (u_free_list.prefetch_pop),
    .handout_blk   (u_free_list.prefetch_head),
    .free_blocks   (status.free_blocks),
    .read_grant    (read_grant),
    .read_blk      (read_blk),
    .complete      (complete)
);
