// Reorder store links proof wrapper

module pfh_store_links_formal
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 2,
    parameter int unsigned NUM_FEEDS    = 2,
    parameter int unsigned STORE_BLOCKS = 4,
    parameter int unsigned STORE_BANKS  = 2,
    parameter int unsigned LIST_DEPTH   = 4,
    parameter int unsigned QUEUE_DEPTH  = 2,
    parameter int unsigned MAX_BLOCKS   = 2
) (
    input logic clk,
    input logic rst_n,

    // Trackers: take a first block for a packet of a length, written by a source
    input logic [NUM_FEEDS-1:0] take,
    input logic [NUM_FEEDS-1:0] take_src,
    input logic [7:0] take_len[NUM_FEEDS],

    // Sources offer their next beat
    input logic [NUM_SRC-1:0] beat_offer,

    // Schedulers drain a number of packets from the front of their list
    input logic [NUM_FEEDS-1:0] drain_go,
    input logic [1:0] drain_size[NUM_FEEDS],
    input logic [NUM_FEEDS-1:0] drain_ready
);

  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);
  localparam int unsigned LIST_W = $clog2(LIST_DEPTH + 1);
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned MAX_LEN = BLOCK_BYTES * MAX_BLOCKS - HELD_DESC_BYTES;

  pfh_path_if wr_bus[NUM_SRC] ();
  pfh_store_ctl_if ctl_bus[NUM_FEEDS] ();
  pfh_drain_if drain_bus[NUM_FEEDS] ();
  pfh_path_if drain_data_bus[NUM_FEEDS] ();
  pfh_status_if #(.NUM_FEEDS(NUM_FEEDS)) status_bus ();

  pfh_reorder_store #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS),
      .STORE_BANKS (STORE_BANKS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr        (wr_bus),
      .ctl       (ctl_bus),
      .drain     (drain_bus),
      .drain_data(drain_data_bus),
      .status    (status_bus)
  );

  // Start in reset and stay out of it
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst_n == started);
  end

  // Store side of the unit, read by name
  logic [NUM_FEEDS-1:0] handle_valid;
  blk_t handle[NUM_FEEDS];
  logic [NUM_SRC-1:0] alloc_grant;
  blk_t alloc_blk;
  logic [NUM_FEEDS-1:0] free_grant;
  blk_t free_blk[NUM_FEEDS];
  logic [QUOTA_W-1:0] free_blocks;
  logic [NUM_FEEDS-1:0] back_valid;
  blk_t back_handle[NUM_FEEDS];
  logic [QUOTA_W-1:0] back_blocks[NUM_FEEDS];

  assign alloc_grant = u_dut.alloc_grant;
  assign alloc_blk   = u_dut.alloc_blk;
  assign free_grant  = u_dut.free_grant;
  assign free_blocks = status_bus.free_blocks;

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_ports
    assign handle_valid[f] = ctl_bus[f].handle_valid;
    assign handle[f] = ctl_bus[f].handle;
    assign free_blk[f] = u_dut.free_blk[f];
    assign back_valid[f] = ctl_bus[f].handback_valid;
    assign back_handle[f] = ctl_bus[f].handback_handle;
    assign back_blocks[f] = ctl_bus[f].handback_blocks;
  end

  // Blocks a packet of a length takes, its descriptor included
  function automatic logic [COUNT_W-1:0] blocks_for(logic [7:0] len);
    return COUNT_W'((32'(len) + HELD_DESC_BYTES + BLOCK_BYTES - 1) / BLOCK_BYTES);
  endfunction

  // Shadow of every block and of the packet each first block stands for
  logic [STORE_BLOCKS-1:0] held;
  logic [ADDR_W-1:0] packet_of[STORE_BLOCKS];
  logic [STORE_BLOCKS-1:0] awaiting;
  logic [STORE_BLOCKS-1:0] drained;
  logic [STORE_BLOCKS-1:0] feed_of;
  logic [COUNT_W-1:0] size_of[STORE_BLOCKS];
  logic [COUNT_W-1:0] allocated_of[STORE_BLOCKS];
  logic [COUNT_W-1:0] freed_of[STORE_BLOCKS];

  // Held lists of the trackers, oldest first
  logic [ADDR_W-1:0] list[NUM_FEEDS][LIST_DEPTH];
  logic [LIST_W-1:0] list_len[NUM_FEEDS];

  // Packets waiting at each source, oldest first
  logic [ADDR_W-1:0] queue_handle[NUM_SRC][QUEUE_DEPTH];
  logic [7:0] queue_len[NUM_SRC][QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_count[NUM_SRC];

  // Blocks promised to taken packets and blocks freed but not handed back
  logic [COUNT_W-1:0] committed;
  logic [COUNT_W-1:0] pending[NUM_FEEDS];

  // Take a first block only with list, queue and store room, so the writers never run dry
  logic [NUM_FEEDS-1:0] take_ok;
  logic [NUM_FEEDS-1:0] src_taken;
  logic [COUNT_W-1:0] promised;

  always_comb begin
    promised  = committed + COUNT_W'(NUM_FEEDS);
    src_taken = '0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      take_ok[f] = take[f] && handle_valid[f] && take_len[f] != '0 &&
          32'(take_len[f]) <= MAX_LEN && 32'(list_len[f]) < LIST_DEPTH &&
          32'(queue_count[take_src[f]]) < QUEUE_DEPTH && !src_taken[take_src[f]] &&
          32'(promised) + 32'(blocks_for(take_len[f])) <= STORE_BLOCKS;
      if (take_ok[f]) begin
        promised = promised + blocks_for(take_len[f]);
        src_taken[take_src[f]] = 1'b1;
      end
    end
  end

  // Link each taken packet behind the tail of its list
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_tracker
    assign ctl_bus[f].handle_take = take_ok[f];
    assign ctl_bus[f].link_valid = take_ok[f] && list_len[f] != '0;
    assign ctl_bus[f].link_from = blk_t'(list[f][list_len[f]-1'b1]);
    assign ctl_bus[f].link_to = handle[f];
  end

  // Send each source's packets in order, holding a beat until it is taken
  logic [NUM_SRC-1:0] offering;
  logic [NUM_SRC-1:0] beat_fire;
  logic [NUM_SRC-1:0] beat_last;
  logic [3:0] beat_index[NUM_SRC];
  logic [ADDR_W-1:0] writing[NUM_SRC];

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_source
    logic [7:0] len;
    logic [3:0] beats;

    assign len = queue_len[s][0];
    assign beats = 4'((len + 8'd15) >> 4);
    assign beat_last[s] = beat_index[s] == beats - 1'b1;
    assign beat_fire[s] = wr_bus[s].valid && wr_bus[s].ready;

    always_comb begin
      wr_bus[s].valid = queue_count[s] != '0 && (beat_offer[s] || offering[s]);
      wr_bus[s].data = '0;
      wr_bus[s].nbytes = beat_last[s] ? PATH_NB_W'(len - {beat_index[s], 4'b0000}) :
          PATH_NB_W'(PATH_BYTES);
      wr_bus[s].first = beat_index[s] == '0;
      wr_bus[s].last = beat_last[s];
      wr_bus[s].error = 1'b0;
      wr_bus[s].meta = '0;
      wr_bus[s].meta.handle = blk_t'(queue_handle[s][0]);
      wr_bus[s].meta.pay_len = len_t'(len);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        offering[s]   <= 1'b0;
        beat_index[s] <= '0;
        writing[s]    <= '0;
      end else begin
        offering[s] <= wr_bus[s].valid && !wr_bus[s].ready;
        if (beat_fire[s]) beat_index[s] <= beat_last[s] ? '0 : beat_index[s] + 1'b1;
        if (beat_fire[s] && wr_bus[s].first) writing[s] <= queue_handle[s][0];
      end
    end
  end

  // Drain the front of a list, holding the request until it is taken
  logic [NUM_FEEDS-1:0] start_pending;
  logic [LIST_W-1:0] start_size[NUM_FEEDS];
  logic [LIST_W-1:0] drain_count[NUM_FEEDS];
  logic [NUM_FEEDS-1:0] start_fire;
  logic [LIST_W-1:0] kept[NUM_FEEDS];

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_sched
    logic [LIST_W-1:0] asked;

    assign asked = LIST_W'(drain_size[f]) + 1'b1;
    assign drain_count[f] = start_pending[f] ? start_size[f] :
        (asked < list_len[f]) ? asked : list_len[f];
    assign drain_bus[f].start_valid = start_pending[f] || (drain_go[f] && list_len[f] != '0);
    assign drain_bus[f].head = blk_t'(list[f][0]);
    assign drain_bus[f].tail = blk_t'(list[f][drain_count[f]-1'b1]);
    assign start_fire[f] = drain_bus[f].start_valid && drain_bus[f].start_ready;
    assign kept[f] = list_len[f] - (start_fire[f] ? drain_count[f] : '0);
    assign drain_data_bus[f].ready = drain_ready[f];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_pending[f] <= 1'b0;
        start_size[f]    <= '0;
      end else begin
        start_pending[f] <= drain_bus[f].start_valid && !drain_bus[f].start_ready;
        start_size[f]    <= drain_count[f];
      end
    end
  end

  // Update the lists, queues and block shadow
  logic [COUNT_W-1:0] committed_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held      <= '0;
      feed_of   <= '0;
      awaiting  <= '0;
      drained   <= '0;
      committed <= '0;
      for (int b = 0; b < STORE_BLOCKS; b++) begin
        packet_of[b]    <= '0;
        size_of[b]      <= '0;
        allocated_of[b] <= '0;
        freed_of[b]     <= '0;
      end
      for (int f = 0; f < NUM_FEEDS; f++) begin
        list_len[f] <= '0;
        pending[f]  <= '0;
        for (int i = 0; i < LIST_DEPTH; i++) list[f][i] <= '0;
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        queue_count[s] <= '0;
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          queue_handle[s][i] <= '0;
          queue_len[s][i]    <= '0;
        end
      end
    end else begin
      committed_next = committed;

      // Retire written packets at their sources
      for (int s = 0; s < NUM_SRC; s++) begin
        if (beat_fire[s] && beat_last[s]) begin
          for (int i = 0; i + 1 < QUEUE_DEPTH; i++) begin
            queue_handle[s][i] <= queue_handle[s][i+1];
            queue_len[s][i]    <= queue_len[s][i+1];
          end
        end
      end

      // Drop drained packets from the front of their list
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (start_fire[f]) begin
          for (int i = 0; i < LIST_DEPTH; i++) begin
            if (LIST_W'(i) < drain_count[f]) drained[list[f][i]] <= 1'b1;
            if (32'(i) + 32'(drain_count[f]) < LIST_DEPTH)
              list[f][i] <= list[f][LIST_W'(i)+drain_count[f]];
          end
        end
      end

      // Hand packets back
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (back_valid[f]) begin
          awaiting[back_handle[f][ADDR_W-1:0]] <= 1'b0;
          drained[back_handle[f][ADDR_W-1:0]]  <= 1'b0;
          committed_next = committed_next - COUNT_W'(back_blocks[f]);
        end
      end

      // Free blocks
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (free_grant[f]) begin
          held[free_blk[f][ADDR_W-1:0]] <= 1'b0;
          freed_of[packet_of[free_blk[f][ADDR_W-1:0]]] <=
              freed_of[packet_of[free_blk[f][ADDR_W-1:0]]] + 1'b1;
        end
        pending[f] <= pending[f] + COUNT_W'(free_grant[f]) -
            (back_valid[f] ? COUNT_W'(back_blocks[f]) : '0);
      end

      // Allocate further blocks to the packet each writer started last
      for (int s = 0; s < NUM_SRC; s++) begin
        if (alloc_grant[s]) begin
          held[alloc_blk[ADDR_W-1:0]] <= 1'b1;
          packet_of[alloc_blk[ADDR_W-1:0]] <= writing[s];
          allocated_of[writing[s]] <= allocated_of[writing[s]] + 1'b1;
        end
      end

      // Take first blocks, queue their packets and append them to the lists
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (take_ok[f]) begin
          held[handle[f][ADDR_W-1:0]]         <= 1'b1;
          awaiting[handle[f][ADDR_W-1:0]]     <= 1'b1;
          packet_of[handle[f][ADDR_W-1:0]]    <= handle[f][ADDR_W-1:0];
          feed_of[handle[f][ADDR_W-1:0]]      <= 1'(f);
          size_of[handle[f][ADDR_W-1:0]]      <= blocks_for(take_len[f]);
          allocated_of[handle[f][ADDR_W-1:0]] <= COUNT_W'(1);
          freed_of[handle[f][ADDR_W-1:0]]     <= '0;
          committed_next = committed_next + blocks_for(take_len[f]);
        end
      end
      committed <= committed_next;

      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (take_ok[f]) list[f][kept[f]] <= handle[f][ADDR_W-1:0];
        list_len[f] <= kept[f] + LIST_W'(take_ok[f]);
      end

      for (int s = 0; s < NUM_SRC; s++) begin
        logic push;
        logic pop;
        logic [ADDR_W-1:0] push_handle;
        logic [7:0] push_len;

        push = 1'b0;
        push_handle = '0;
        push_len = '0;
        for (int f = 0; f < NUM_FEEDS; f++) begin
          if (take_ok[f] && take_src[f] == 1'(s)) begin
            push = 1'b1;
            push_handle = handle[f][ADDR_W-1:0];
            push_len = take_len[f];
          end
        end
        pop = beat_fire[s] && beat_last[s];
        if (push) begin
          queue_handle[s][queue_count[s]-QUEUE_W'(pop)] <= push_handle;
          queue_len[s][queue_count[s]-QUEUE_W'(pop)]    <= push_len;
        end
        queue_count[s] <= queue_count[s] + QUEUE_W'(push) - QUEUE_W'(pop);
      end
    end
  end

  // Offer and allocate only blocks that no packet holds
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_handle_checks
    a_handle_unheld :
    assert property (@(posedge clk) disable iff (!rst_n)
        !handle_valid[f] || (32'(handle[f]) < STORE_BLOCKS && !held[handle[f][ADDR_W-1:0]]));
  end

  logic alloc_any;
  logic [ADDR_W-1:0] alloc_packet;
  logic alloc_short;

  always_comb begin
    alloc_any = 1'b0;
    alloc_packet = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (alloc_grant[s]) begin
        alloc_any = 1'b1;
        alloc_packet = writing[s];
      end
    end
    alloc_short = allocated_of[alloc_packet] < size_of[alloc_packet];
  end

  a_alloc_unheld :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_any || (32'(alloc_blk) < STORE_BLOCKS && !held[alloc_blk[ADDR_W-1:0]]));

  // Give a packet exactly the blocks its length needs
  a_alloc_within :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_any || alloc_short);

  // Free only a held block of a packet that its own feed drains, so each block comes back once
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_free_checks
    logic [ADDR_W-1:0] block;
    logic [ADDR_W-1:0] packet;
    logic [ADDR_W-1:0] back;
    logic back_whole;

    assign block = free_blk[f][ADDR_W-1:0];
    assign back  = back_handle[f][ADDR_W-1:0];

    always_comb begin
      packet = packet_of[block];
      back_whole = freed_of[back] == size_of[back] && 32'(back_blocks[f]) == 32'(size_of[back]);
    end

    a_free_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !free_grant[f] || (32'(free_blk[f]) < STORE_BLOCKS && held[block]));

    a_free_own_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        !free_grant[f] || (drained[packet] && feed_of[packet] == 1'(f)));

    // Hand a packet back once all of its blocks are free, with its block count
    a_handback_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        !back_valid[f] || (32'(back_handle[f]) < STORE_BLOCKS && awaiting[back] &&
        drained[back] && feed_of[back] == 1'(f) && back_whole));
  end

  // Held plus free blocks equal the store, counting freed blocks until their handback
  logic [COUNT_W-1:0] held_count;

  always_comb begin
    held_count = '0;
    for (int b = 0; b < STORE_BLOCKS; b++) held_count = held_count + COUNT_W'(held[b]);
    for (int f = 0; f < NUM_FEEDS; f++) held_count = held_count + pending[f];
  end

  a_held_plus_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held_count) + 32'(free_blocks) == STORE_BLOCKS);

  // Reach a handback and the reuse of a freed block
  logic [STORE_BLOCKS-1:0] recycled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recycled <= '0;
    end else begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (free_grant[f]) recycled[free_blk[f][ADDR_W-1:0]] <= 1'b1;
      end
    end
  end

  c_handback :
  cover property (@(posedge clk) disable iff (!rst_n) back_valid != '0);

  c_reuse_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_ok[0] && recycled[handle[0][ADDR_W-1:0]]);

  c_reuse_next :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_any && recycled[alloc_blk[ADDR_W-1:0]]);

  logic free_recycled;

  always_comb begin
    free_recycled = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (free_grant[f] && recycled[free_blk[f][ADDR_W-1:0]]) free_recycled = 1'b1;
    end
  end

  logic back_longest;

  always_comb begin
    back_longest = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (back_valid[f] && 32'(back_blocks[f]) == MAX_BLOCKS) back_longest = 1'b1;
    end
  end

  c_handback_longest :
  cover property (@(posedge clk) disable iff (!rst_n) back_longest);

  c_free_again :
  cover property (@(posedge clk) disable iff (!rst_n) free_recycled);

endmodule
