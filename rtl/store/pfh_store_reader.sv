// Reorder store drain reader

module pfh_store_reader
  import pfh_pkg::*;
#(
    localparam int unsigned BLOCK_DW = BLOCK_BYTES * 8
) (
    input logic clk,
    input logic rst_n,

    // Drain request and packet beats
    pfh_drain_if.store drain,
    pfh_path_if.src    out,

    // Completion mark lookup, and the marks set this cycle
    output logic lookup_req,
    output blk_t lookup_blk,
    input  logic lookup_grant,
    input  logic lookup_hit,
    input  logic set_valid,
    input  blk_t set_blk,

    // Block read
    output logic                read_req,
    output blk_t                read_blk,
    input  logic                read_grant,
    input  logic                read_resp,
    input  logic [BLOCK_DW-1:0] read_data,

    // Block link read
    output logic blink_req,
    output blk_t blink_blk,
    input  logic blink_grant,
    input  logic blink_resp,
    input  blk_t blink_data,

    // Packet link read, taken in the cycle it is asked for
    output logic plink_req,
    output blk_t plink_blk,
    input  logic plink_resp,
    input  blk_t plink_data,

    // Block release
    output logic free_req,
    output blk_t free_blk,
    input  logic free_grant,

    // Packet handed back to the tracker
    output logic               handback_valid,
    output blk_t               handback_handle,
    output logic [QUOTA_W-1:0] handback_blocks
);

  localparam int unsigned LANES = BLOCK_BYTES / PATH_BYTES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DESC_W = HELD_DESC_BYTES * 8;
  localparam int unsigned DESC_LANES = HELD_DESC_BYTES / PATH_BYTES;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_BYTES);
  localparam int unsigned BLKCNT_W = LEN_W - BLOCK_SHIFT + 2;
  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned FREE_DEPTH = 2;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned FREE_CNT_W = $clog2(FREE_DEPTH + 1);

  typedef enum logic {
    FETCH_IDLE,
    FETCH_BLOCK
  } fetch_state_e;

  typedef struct packed {
    blk_t                handle;
    logic [BLOCK_DW-1:0] data;
  } block_t;

  typedef struct packed {
    blk_t               blk;
    logic               packet_end;
    logic               with_handle;
    blk_t               handle;
    logic [QUOTA_W-1:0] blocks;
  } release_t;

  // Fetch state
  fetch_state_e                  state;
  blk_t                          cur;
  blk_t                          packet;
  blk_t                          tail;
  logic                          cur_first;
  logic         [  BLKCNT_W-1:0] left;
  logic         [  BLKCNT_W-1:0] packet_blocks;
  logic                          need_read;
  logic                          need_blink;
  logic                          need_plink;
  blk_t                          next_blk;
  blk_t                          next_packet;
  blk_t                          cur_next;

  logic                          gate_next;
  logic                          done;
  logic                          advance;
  logic                          packet_end;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the payload length of the descriptor steers the fetch.
  held_desc_t                    resp_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [  BLKCNT_W-1:0] resp_blocks;
  logic         [  BLKCNT_W-1:0] left_now;
  logic         [  BLKCNT_W-1:0] blocks_now;
  blk_t                          next_blk_now;
  blk_t                          next_packet_now;

  // Fetch state at the next clock edge
  fetch_state_e                  state_next;
  blk_t                          packet_next;
  blk_t                          tail_next;
  logic                          cur_first_next;
  logic         [  BLKCNT_W-1:0] left_next;
  logic         [  BLKCNT_W-1:0] packet_blocks_next;
  logic                          need_read_next;
  logic                          need_blink_next;
  logic                          need_plink_next;
  logic                          known_next;
  logic                          next_known_next;
  logic                          next_valid_next;
  logic         [ BUF_CNT_W-1:0] buf_count_next;

  // Completion of the current and the next packet
  logic                          known;
  logic                          next_known;
  logic                          next_valid;
  logic                          start;
  logic                          next_move;
  logic                          ask_cur;
  logic                          ask_next;
  logic                          cur_ok_now;
  logic                          next_ok_now;

  // Block buffer and release queue
  block_t                        buf_in;
  block_t                        buf_head;
  logic                          buf_in_ready;
  logic                          buf_valid;
  logic                          buf_pop;
  logic                          free_in_ready;
  release_t                      free_in;
  release_t                      free_head;
  logic                          free_push;
  logic                          free_pop;
  logic                          handle_turn;
  logic                          released_all;

  logic         [ BUF_CNT_W-1:0] buf_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // The release queue's occupancy is not needed, its ready flag suffices.
  logic         [FREE_CNT_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Emitter state
  logic                          em_active;
  logic         [    LANE_W-1:0] em_lane;
  len_t                          em_left;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved bits and the session tag do not travel on the path.
  held_desc_t                    head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    LANE_W-1:0] lane_now;
  len_t                          beat_left;
  logic                          beat_last;
  logic         [   PATH_DW-1:0] beat_data;
  logic                          beat;

  // Read a packet only once the writer has marked it whole. The block and block link requests
  // are registered, so they are formed from the state that the next clock edge loads.
  assign gate_next = (state_next == FETCH_BLOCK) && (!cur_first_next || known_next);
  assign plink_req = (state == FETCH_BLOCK) && need_plink;
  assign read_blk  = cur;
  assign blink_blk = cur;
  assign plink_blk = cur;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_req  <= 1'b0;
      blink_req <= 1'b0;
    end else begin
      read_req  <= gate_next && need_read_next && (buf_count_next != BUF_CNT_W'(BUF_DEPTH));
      blink_req <= gate_next && need_blink_next;
    end
  end

  // Take link and length results as they arrive
  assign resp_desc = read_data[DESC_W-1:0];
  assign resp_blocks = BLKCNT_W'((32'(resp_desc.pay_len) + HELD_DESC_BYTES + BLOCK_BYTES - 1) >>
                                 BLOCK_SHIFT);
  assign blocks_now = (cur_first && read_resp) ? resp_blocks : packet_blocks;
  assign left_now = (cur_first && read_resp) ? resp_blocks - 1'b1 : left;
  assign next_blk_now = blink_resp ? blink_data : next_blk;
  assign next_packet_now = plink_resp ? plink_data : next_packet;

  // Move on once every read of the block has returned
  assign done = (state == FETCH_BLOCK) && !need_read && !need_blink && !need_plink;
  assign advance = done && free_in_ready;

  // Compare the fresh payload length directly, because the mark lookup follows this result
  assign packet_end = (cur_first && read_resp) ?
      (resp_desc.pay_len <= len_t'(BLOCK_BYTES - HELD_DESC_BYTES)) : (left == '0);

  // Pick the next block
  always_comb begin
    cur_next = cur;
    if (start) cur_next = drain.head;
    else if (advance && !packet_end) cur_next = next_blk_now;
    else if (advance && packet != tail) cur_next = next_packet_now;
  end

  // Ask for the mark of the current packet, else for the next one once its link is in the
  // register. Both are asked from flops, so a drain start and a fresh link wait a cycle.
  assign start = drain.start_valid && drain.start_ready;
  assign next_move = advance && packet_end && packet != tail;
  assign ask_cur = (state == FETCH_BLOCK) && !known;
  assign ask_next = (state == FETCH_BLOCK) && next_valid && !next_known;
  assign lookup_req = ask_cur || ask_next;
  assign lookup_blk = ask_cur ? packet : next_packet;

  // Take a lookup answer or a set that names the packet
  assign cur_ok_now = known || (set_valid && set_blk == packet) ||
      (lookup_grant && ask_cur && lookup_hit);
  assign next_ok_now = (!plink_resp && next_known) || (set_valid && set_blk == next_packet_now) ||
      (lookup_grant && !ask_cur && ask_next && lookup_hit);

  always_comb begin
    if (start) begin
      known_next      = 1'b0;
      next_known_next = 1'b0;
      next_valid_next = 1'b0;
    end else if (next_move) begin
      known_next      = next_ok_now;
      next_known_next = 1'b0;
      next_valid_next = 1'b0;
    end else begin
      known_next      = cur_ok_now;
      next_known_next = next_ok_now;
      next_valid_next = next_valid || plink_resp;
    end
  end

  always_comb begin
    state_next         = state;
    packet_next        = packet;
    tail_next          = tail;
    cur_first_next     = cur_first;
    left_next          = left;
    packet_blocks_next = packet_blocks;
    need_read_next     = need_read && !read_grant;
    need_blink_next    = need_blink && !blink_grant;
    need_plink_next    = need_plink && !plink_req;
    if (cur_first && read_resp) begin
      packet_blocks_next = resp_blocks;
      left_next          = resp_blocks - 1'b1;
    end

    // Drop a block link read still waiting once the packet turns out to be one block
    if (cur_first && read_resp && resp_blocks == BLKCNT_W'(1)) need_blink_next = 1'b0;

    if (start) begin
      state_next      = FETCH_BLOCK;
      packet_next     = drain.head;
      tail_next       = drain.tail;
      cur_first_next  = 1'b1;
      need_read_next  = 1'b1;
      need_blink_next = 1'b1;
      need_plink_next = drain.head != drain.tail;
    end else if (advance) begin
      if (!packet_end) begin
        cur_first_next  = 1'b0;
        left_next       = left_now - 1'b1;
        need_read_next  = 1'b1;
        need_blink_next = left_now != BLKCNT_W'(1);
      end else if (packet == tail) begin
        state_next = FETCH_IDLE;
      end else begin
        packet_next     = next_packet_now;
        cur_first_next  = 1'b1;
        need_read_next  = 1'b1;
        need_blink_next = 1'b1;
        need_plink_next = next_packet_now != tail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= FETCH_IDLE;
      cur           <= '0;
      packet        <= '0;
      tail          <= '0;
      cur_first     <= 1'b0;
      left          <= '0;
      packet_blocks <= '0;
      need_read     <= 1'b0;
      need_blink    <= 1'b0;
      need_plink    <= 1'b0;
      next_blk      <= '0;
      next_packet   <= '0;
      known         <= 1'b0;
      next_known    <= 1'b0;
      next_valid    <= 1'b0;
    end else begin
      state         <= state_next;
      cur           <= cur_next;
      packet        <= packet_next;
      tail          <= tail_next;
      cur_first     <= cur_first_next;
      left          <= left_next;
      packet_blocks <= packet_blocks_next;
      need_read     <= need_read_next;
      need_blink    <= need_blink_next;
      need_plink    <= need_plink_next;
      known         <= known_next;
      next_known    <= next_known_next;
      next_valid    <= next_valid_next;
      if (blink_resp) next_blk <= blink_data;
      if (plink_resp) next_packet <= plink_data;
    end
  end

  assign drain.start_ready = rst_n && (state == FETCH_IDLE);

  // Release each block once its data and links are read. The first block of a longer packet
  // goes last, with the packet's last block, because it must not be offered as a handle before
  // the packet is handed back.
  assign free_push = advance && !(cur_first && !packet_end);

  always_comb begin
    free_in.blk         = cur;
    free_in.packet_end  = packet_end;
    free_in.with_handle = packet_end && !cur_first;
    free_in.handle      = packet;
    free_in.blocks      = QUOTA_W'(blocks_now);
  end

  pfh_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (free_in),
      .out_valid(free_req),
      .out_ready(free_pop),
      .out_data (free_head),
      .count    (free_count)
  );

  // Release the first block after the last one
  assign released_all = !free_head.with_handle || handle_turn;
  assign free_pop = free_grant && released_all;
  assign free_blk = handle_turn ? free_head.handle : free_head.blk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handle_turn <= 1'b0;
    end else if (free_grant) begin
      handle_turn <= !released_all;
    end
  end

  // Hand a packet back once every block of it is on the free list, so the tracker never counts a
  // block as free that a writer cannot yet allocate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handback_valid  <= 1'b0;
      handback_handle <= '0;
      handback_blocks <= '0;
    end else begin
      handback_valid  <= free_pop && free_head.packet_end;
      handback_handle <= free_head.handle;
      handback_blocks <= free_head.blocks;
    end
  end

  // Buffer read blocks for the emitter
  always_comb begin
    buf_in.handle = packet;
    buf_in.data   = read_data;
  end

  pfh_fifo #(
      .WIDTH($bits(block_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_resp),
      .in_ready (buf_in_ready),
      .in_data  (buf_in),
      .out_valid(buf_valid),
      .out_ready(buf_pop),
      .out_data (buf_head),
      .count    (buf_count)
  );

  assign buf_count_next = buf_count + BUF_CNT_W'(read_resp && buf_in_ready) -
      BUF_CNT_W'(buf_valid && buf_pop);

  // Cut the block into beats, payload after the descriptor
  assign head_desc = buf_head.data[DESC_W-1:0];
  assign lane_now = em_active ? em_lane : LANE_W'(DESC_LANES);
  assign beat_left = em_active ? em_left : head_desc.pay_len;
  assign beat_last = beat_left <= len_t'(PATH_BYTES);

  always_comb begin
    beat_data = buf_head.data[int'(lane_now)*PATH_DW+:PATH_DW];
    for (int k = 0; k < PATH_BYTES; k++) begin
      if (beat_last && len_t'(k) >= beat_left) beat_data[8*k+:8] = '0;
    end
  end

  assign out.valid  = rst_n && buf_valid;
  assign out.data   = beat_data;
  assign out.nbytes = beat_last ? PATH_NB_W'(beat_left) : PATH_NB_W'(PATH_BYTES);
  assign out.first  = !em_active;
  assign out.last   = beat_last;
  assign out.error  = 1'b0;

  // Rebuild the packet header from the descriptor
  always_comb begin
    out.meta              = '0;
    out.meta.from_store   = 1'b1;
    out.meta.handle       = buf_head.handle;
    out.meta.src          = head_desc.src;
    out.meta.count        = head_desc.count;
    out.meta.first_idx    = head_desc.first_idx;
    out.meta.last_idx     = head_desc.last_idx;
    out.meta.seq          = head_desc.seq;
    out.meta.ingress_time = head_desc.ingress_time;
    out.meta.flags        = head_desc.flags;
    out.meta.pay_len      = head_desc.pay_len;
  end

  assign beat = out.valid && out.ready;
  assign buf_pop = beat && (beat_last || lane_now == LANE_W'(LANES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      em_active <= 1'b0;
      em_lane   <= '0;
      em_left   <= '0;
    end else if (beat) begin
      em_active <= !beat_last;
      em_lane   <= lane_now + 1'b1;
      em_left   <= beat_left - len_t'(PATH_BYTES);
    end
  end

endmodule
