// Line FIFO proof wrapper

module pfh_line_fifo_formal
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS  = 2,
    parameter int unsigned SRC_INDEX  = 1,
    parameter int unsigned FIFO_WORDS = 4,
    parameter int unsigned PKT_DEPTH  = 4,
    parameter bit          INVARIANTS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Filter side
    input logic               start_valid,
    input len_t               pay_len,
    input logic               beat_valid,
    input logic [LINE_DW-1:0] beat_data,
    input logic [        3:0] beat_bytes,
    input logic               beat_last,
    input logic               beat_error,

    // Verdict bus, one lane per feed
    input logic    [NUM_FEEDS-1:0] verdict_valid,
    input src_t                    verdict_src   [NUM_FEEDS],
    input action_e                 verdict_action[NUM_FEEDS],
    input logic    [NUM_FEEDS-1:0] verdict_last,
    input feed_t                   verdict_feed  [NUM_FEEDS],

    // Readers
    input logic [NUM_FEEDS-1:0] sel_valid,
    input src_t                 sel_src    [NUM_FEEDS],
    input logic [NUM_FEEDS-1:0] feed_ready,
    input logic                 store_ready,

    // Free choices of the tracked packet, word and read
    input logic pick_packet,
    input logic pick_word,
    input logic pick_stream
);

  localparam int unsigned NUM_SRC = NUM_FEEDS + 1;
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned WORD_BITS = LINE_DW;

  pfh_ingress_if in_bus ();
  pfh_verdict_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) verdict_bus ();
  pfh_verdict_room_if room_bus ();
  pfh_feedpath_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) feedpath_bus ();
  pfh_read_port_if read_bus ();
  pfh_path_if store_bus ();

  pfh_line_fifo #(
      .NUM_SRC   (NUM_SRC),
      .NUM_FEEDS (NUM_FEEDS),
      .FIFO_WORDS(FIFO_WORDS),
      .PKT_DEPTH (PKT_DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_index   (src_t'(SRC_INDEX)),
      .in          (in_bus),
      .verdict     (verdict_bus),
      .verdict_room(room_bus),
      .feedpath    (feedpath_bus),
      .read_port   (read_bus),
      .store_wr    (store_bus)
  );

  // Start in reset and stay out of it
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst_n == started);
  end

  // Drive the filter side
  // Only the payload length of the start word steers the FIFO.
  always_comb begin
    in_bus.desc_room = 1'b1;
    in_bus.start_valid = start_valid;
    in_bus.start = '0;
    in_bus.start.pay_len = pay_len;
    in_bus.beat_valid = beat_valid;
    in_bus.beat_data = beat_data;
    in_bus.beat_bytes = beat_bytes;
    in_bus.beat_last = beat_last;
    in_bus.beat_error = beat_error;
    in_bus.beat_stamp_early = '0;
    in_bus.beat_stamp_late = '0;
    in_bus.beat_split = '0;
    in_bus.held_valid = 1'b0;
    in_bus.held_data = '0;
    in_bus.held_bytes = '0;
    in_bus.held_last = 1'b0;
    in_bus.held_stamp_early = '0;
    in_bus.held_stamp_late = '0;
    in_bus.held_split = '0;
  end

  // Drive the verdict bus and the readers
  // The descriptor, handle and block count only pass through, so they are left at zero.
  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      verdict_bus.valid[f] = verdict_valid[f];
      verdict_bus.src[f] = verdict_src[f];
      verdict_bus.verdict[f] = '0;
      verdict_bus.verdict[f].action = verdict_action[f];
      verdict_bus.verdict[f].last = verdict_last[f];
      verdict_bus.verdict[f].feed = verdict_feed[f];
      feedpath_bus.sel_valid[f] = sel_valid[f];
      feedpath_bus.sel_src[f] = sel_src[f];
      feedpath_bus.ready[f] = feed_ready[f];
    end
    verdict_bus.room = '0;
    store_bus.ready  = store_ready;
  end

  // Follow the filter's packets
  logic in_packet;
  logic [BYTES_W-1:0] sent;
  logic [BYTES_W-1:0] limit;
  logic reserved;
  logic [BYTES_W-1:0] start_bytes;
  logic [COUNT_W-1:0] packets_started;
  logic [COUNT_W-1:0] filling;
  logic [COUNT_W-1:0] beat_packet;
  logic [COUNT_W-1:0] words_in;
  logic [COUNT_W-1:0] beat_word;
  logic [BYTES_W-1:0] beat_sent;
  logic [BYTES_W-1:0] beat_limit;
  logic beat_take;

  assign start_bytes = BYTES_W'({(BYTES_W'(pay_len) + BYTES_W'(7)) >> 3, 3'b000});
  assign beat_packet = start_valid ? packets_started : filling;
  assign beat_word = start_valid ? '0 : words_in;
  assign beat_sent = start_valid ? '0 : sent;
  assign beat_limit = !start_valid ? limit : (pay_len != '0) ? BYTES_W'(pay_len) :
      BYTES_W'(in_bus.free_bytes);
  assign beat_take = beat_valid && in_bus.beat_ready;

  // Admit a packet only with room, as the filter does, and give a length of zero to a packet
  // that takes words as they come, as the recovery input does
  always_comb begin
    if (rst_n && start_valid) begin
      assume (!in_packet);
      assume (in_bus.free_bytes != '0);
      assume (start_bytes <= BYTES_W'(in_bus.free_bytes));
    end
  end

  // Send beats only inside a packet and within its length, full but for the last. A last beat
  // may carry no byte, also once the packet has sent all it may.
  always_comb begin
    if (rst_n && beat_valid) begin
      assume (in_packet || start_valid);
      assume (beat_bytes <= 4'd8);
      assume (beat_last || beat_bytes == 4'd8);
      assume (beat_sent + BYTES_W'(beat_bytes) <= beat_limit);
      assume (beat_last || !beat_error);
    end
  end

  // Hold a beat that was not taken
  logic beat_waiting;
  logic [LINE_DW-1:0] data_before;
  logic [3:0] bytes_before;
  logic last_before;
  logic error_before;

  always_ff @(posedge clk) begin
    beat_waiting <= rst_n && beat_valid && !in_bus.beat_ready;
    data_before  <= beat_data;
    bytes_before <= beat_bytes;
    last_before  <= beat_last;
    error_before <= beat_error;
  end

  always_comb begin
    if (rst_n && beat_waiting) begin
      assume (beat_valid && !start_valid);
      assume (beat_data == data_before && beat_bytes == bytes_before);
      assume (beat_last == last_before && beat_error == error_before);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet       <= 1'b0;
      sent            <= '0;
      limit           <= '0;
      reserved        <= 1'b0;
      packets_started <= '0;
      filling         <= '0;
      words_in        <= '0;
    end else begin
      if (start_valid) begin
        packets_started <= packets_started + 1'b1;
        filling         <= packets_started;
        limit           <= beat_limit;
        reserved        <= pay_len != '0;
        in_packet       <= 1'b1;
        sent            <= '0;
        words_in        <= '0;
      end
      if (beat_take) begin
        sent     <= beat_sent + BYTES_W'(beat_bytes);
        words_in <= beat_word + COUNT_W'(beat_bytes != '0);
        if (beat_last) in_packet <= 1'b0;
      end
    end
  end

  // Send verdicts only for started packets, with room, one a cycle to this source
  logic [NUM_FEEDS-1:0] hits;
  logic hit;
  action_e hit_action;
  logic hit_last;
  logic hit_stream;
  logic [COUNT_W-1:0] decided;
  logic [COUNT_W-1:0] streams_issued;
  logic [COUNT_W-1:0] streams_done;

  always_comb begin
    hit_action = ACT_DROP;
    hit_last   = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      hits[f] = verdict_valid[f] && verdict_src[f] == src_t'(SRC_INDEX);
      if (hits[f]) begin
        hit_action = verdict_action[f];
        hit_last   = verdict_last[f];
      end
    end
  end

  assign hit = hits != '0;
  assign hit_stream = hit && (hit_action == ACT_STORE || hit_action == ACT_FEED);

  always_comb begin
    if (rst_n) begin
      assume ((hits & (hits - 1'b1)) == '0);
      for (int f = 0; f < NUM_FEEDS; f++) assume (verdict_action[f] != action_e'(2'd3));
      if (hit) begin
        assume (room_bus.room);
        assume (decided != packets_started);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided        <= '0;
      streams_issued <= '0;
    end else begin
      if (hit && hit_last) decided <= decided + 1'b1;
      if (hit_stream) streams_issued <= streams_issued + 1'b1;
    end
  end

  // Beats taken at the two read ports
  logic feed_taken;
  logic out_take;

  always_comb begin
    feed_taken = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (read_bus.dest == feed_t'(f))
        feed_taken = sel_valid[f] && sel_src[f] == src_t'(SRC_INDEX) && feed_ready[f];
    end
  end

  assign out_take = (store_bus.valid && store_ready) || (read_bus.valid && feed_taken);

  logic [PATH_DW-1:0] out_data;
  logic [PATH_NB_W-1:0] out_nbytes;
  logic out_first;
  logic out_last;
  logic out_error;
  logic out_valid;

  assign out_valid  = store_bus.valid || read_bus.valid;
  assign out_data   = store_bus.valid ? store_bus.data : read_bus.data;
  assign out_nbytes = store_bus.valid ? store_bus.nbytes : read_bus.nbytes;
  assign out_first  = store_bus.valid ? store_bus.first : read_bus.first;
  assign out_last   = store_bus.valid ? store_bus.last : read_bus.last;
  assign out_error  = store_bus.valid ? store_bus.error : read_bus.error;

  logic [COUNT_W-1:0] beats_out;
  logic [BYTES_W-1:0] bytes_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streams_done <= '0;
      beats_out    <= '0;
      bytes_out    <= '0;
    end else if (out_take) begin
      beats_out <= out_last ? '0 : beats_out + 1'b1;
      bytes_out <= out_last ? '0 : bytes_out + BYTES_W'(out_nbytes);
      if (out_last) streams_done <= streams_done + 1'b1;
    end
  end

  // Pick one packet, one of its words and one of its reads
  logic packet_armed;
  logic [COUNT_W-1:0] tracked_packet;
  logic word_armed;
  logic [COUNT_W-1:0] tracked_word;
  logic [WORD_BITS-1:0] tracked_data;
  logic [3:0] tracked_bytes;
  logic [BYTES_W-1:0] tracked_total;
  logic tracked_done;
  logic tracked_error;
  logic stream_armed;
  logic [COUNT_W-1:0] tracked_stream;
  logic packet_pick;
  logic beat_tracked;

  assign packet_pick  = start_valid && pick_packet && !packet_armed;
  assign beat_tracked = packet_pick || (packet_armed && beat_packet == tracked_packet);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_armed  <= 1'b0;
      word_armed    <= 1'b0;
      stream_armed  <= 1'b0;
      tracked_total <= '0;
      tracked_done  <= 1'b0;
      tracked_error <= 1'b0;
    end else begin
      if (packet_pick) begin
        packet_armed   <= 1'b1;
        tracked_packet <= packets_started;
      end
      if (beat_take && beat_tracked) begin
        tracked_total <= beat_sent + BYTES_W'(beat_bytes);
        if (beat_last) begin
          tracked_done  <= 1'b1;
          tracked_error <= beat_error;
        end
        if (pick_word && !word_armed && beat_bytes != '0) begin
          word_armed    <= 1'b1;
          tracked_word  <= beat_word;
          tracked_data  <= beat_data;
          tracked_bytes <= beat_bytes;
        end
      end
      if (hit_stream && packet_armed && decided == tracked_packet && pick_stream &&
          !stream_armed) begin
        stream_armed   <= 1'b1;
        tracked_stream <= streams_issued;
      end
    end
  end

  // Compare the tracked word where the tracked read carries it
  logic stream_now;
  logic word_now;
  logic [WORD_BITS-1:0] word_out;
  logic [WORD_BITS-1:0] byte_mask;

  assign stream_now = stream_armed && streams_done == tracked_stream;
  assign word_now   = stream_now && word_armed && beats_out == (tracked_word >> 1);
  assign word_out   = tracked_word[0] ? out_data[PATH_DW-1:WORD_BITS] : out_data[WORD_BITS-1:0];

  always_comb begin
    byte_mask = '0;
    for (int k = 0; k < WORD_BITS / 8; k++) begin
      if (4'(k) < tracked_bytes) byte_mask[8*k+:8] = 8'hff;
    end
  end

  // Take each word out of its own packet and place, in order
  a_word_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_take && word_now) || (word_out & byte_mask) == (tracked_data & byte_mask));

  a_word_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_take && word_now) ||
      32'(out_nbytes) >= (32'(tracked_word[0]) * 8 + 32'(tracked_bytes)));

  // Deliver every byte of the packet in each read of it, with its error flag, and nothing more
  a_read_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_take && stream_now && out_last) ||
      (tracked_done && bytes_out + BYTES_W'(out_nbytes) == tracked_total &&
       out_error == tracked_error));

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_take && stream_now) || bytes_out + BYTES_W'(out_nbytes) <= tracked_total);

  a_read_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_valid && stream_now) || out_first == (beats_out == '0));

  // Read only for a store or feed verdict, never for a drop
  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || streams_done != streams_issued);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_bus.valid && read_bus.valid));

  // Take every payload beat of an admitted packet at once, so a line is never held back
  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_valid || in_bus.beat_ready);

  // Return all space once no packet is held
  a_space_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.pkt_count != '0 ||
      (32'(u_dut.avail) == FIFO_WORDS && u_dut.reserve == '0));

  // Tie the space registers to the packets held, the invariants that let induction close
  if (INVARIANTS) begin : g_invariants
    localparam int unsigned PKT_W = $clog2(PKT_DEPTH);

    logic [PKT_W-1:0] slot;
    logic [31:0] held_words;
    logic others_done;
    logic fill_bytes_ok;

    always_comb begin
      held_words  = '0;
      others_done = 1'b1;
      for (int j = 0; j < PKT_DEPTH; j++) begin
        slot = PKT_W'(u_dut.pkt_rd_idx + PKT_W'(j));
        if (32'(j) < 32'(u_dut.pkt_count)) begin
          held_words = held_words + ((32'(u_dut.pkt_bytes[slot]) + 7) >> 3);
          if (!(in_packet && slot == u_dut.fill_idx) && !u_dut.pkt_done[slot]) others_done = 1'b0;
        end
      end
      fill_bytes_ok = u_dut.pkt_bytes[u_dut.fill_idx] == sent && u_dut.fill_bytes == sent;
    end

    a_inv_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(u_dut.pkt_count) < PKT_DEPTH &&
        PKT_W'(u_dut.pkt_wr_idx - u_dut.pkt_rd_idx) == PKT_W'(u_dut.pkt_count));

    a_inv_filling :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_packet == (u_dut.pkt_count != '0 && !u_dut.pkt_done[u_dut.fill_idx]) &&
        in_packet == u_dut.filling &&
        (!in_packet || (u_dut.fill_idx == PKT_W'(u_dut.pkt_wr_idx - 1'b1) &&
        fill_bytes_ok && u_dut.fill_limit == limit && sent[2:0] == '0)));

    a_inv_done :
    assert property (@(posedge clk) disable iff (!rst_n) others_done);

    a_inv_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(u_dut.avail) + 32'(u_dut.reserve) + held_words == FIFO_WORDS);

    a_inv_reserve :
    assert property (@(posedge clk) disable iff (!rst_n)
        (in_packet && reserved) ?
        (32'(u_dut.reserve) + 32'(sent >> 3) == (32'(limit) + 7) >> 3 && sent <= limit &&
         limit != '0) :
        u_dut.reserve == '0);

    a_inv_unreserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_packet || reserved ||
        (8 * (32'(u_dut.avail) + 32'(sent >> 3)) >= 32'(limit) && limit != '0));

    a_inv_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_dut.out_valid || (u_dut.pkt_count != '0 && u_dut.vq_stored &&
        (u_dut.vq_head.action == ACT_STORE || u_dut.vq_head.action == ACT_FEED) &&
        (!u_dut.out_last || u_dut.hp_done)));

    a_inv_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.issued_last == (u_dut.out_valid && u_dut.out_last));

    a_inv_verdicts :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(u_dut.u_verdicts.count) <= 4 &&
        2'(u_dut.u_verdicts.wr_ptr - u_dut.u_verdicts.rd_ptr) == 2'(u_dut.u_verdicts.count));
  end

  // Reach a read across the end of the payload RAM and a reuse of the first packet slot
  c_word_checked :
  cover property (@(posedge clk) disable iff (!rst_n) out_take && word_now);

  c_read_wraps :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_take && stream_now && u_dut.rd_word < u_dut.hp_start);

  c_slot_reused :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_valid && 32'(packets_started) == PKT_DEPTH);

endmodule
