// Line FIFO

module pfh_line_fifo
  import pfh_pkg::*;
#(
    // Kept for the common instance signature
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_SRC   = 9,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS = 4,

    // Payload words and packet slots, cut down only by the proofs
    parameter int unsigned FIFO_WORDS = FIFO_BYTES / (LINE_DW / 8),
    parameter int unsigned PKT_DEPTH  = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input src_t                    src_index,
          pfh_ingress_if.fifo      in,
          pfh_verdict_if.fifo      verdict,
          pfh_verdict_room_if.fifo verdict_room,
          pfh_feedpath_if.fifo     feedpath,
          pfh_read_port_if.fifo    read_port,
          pfh_path_if.src          store_wr
);

  localparam int unsigned WORD_BYTES = LINE_DW / 8;
  localparam int unsigned ROWS = FIFO_WORDS / 2;
  localparam int unsigned WADDR_W = $clog2(FIFO_WORDS);
  localparam int unsigned ROW_W = WADDR_W - 1;
  localparam int unsigned AVAIL_W = WADDR_W + 1;
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam int unsigned BEAT_W = BYTES_W - 4;
  localparam int unsigned PKT_W = $clog2(PKT_DEPTH);
  localparam int unsigned VQ_DEPTH = 4;

  // Packet boundaries
  logic [WADDR_W-1:0] pkt_start[PKT_DEPTH];
  logic [BYTES_W-1:0] pkt_bytes[PKT_DEPTH];
  logic [PKT_DEPTH-1:0] pkt_done;
  logic [PKT_DEPTH-1:0] pkt_error;
  logic [PKT_W-1:0] pkt_wr_idx;
  logic [PKT_W-1:0] pkt_rd_idx;
  logic [PKT_W-1:0] fill_idx;
  logic [PKT_W:0] pkt_count;

  // Space accounting in 8-byte words
  logic [AVAIL_W-1:0] avail;
  logic [AVAIL_W-1:0] reserve;
  logic [WADDR_W-1:0] wr_word;

  logic start;
  logic beat_fire;
  logic word_write;
  logic [PKT_W-1:0] beat_entry;
  logic [AVAIL_W-1:0] start_words;
  logic [AVAIL_W-1:0] res_base;
  logic [AVAIL_W-1:0] res_after;
  logic unreserved;
  logic tail_fire;
  logic [AVAIL_W-1:0] avail_adjust;
  logic release_pkt;
  logic [AVAIL_W-1:0] release_words;
  logic [BYTES_W-1:0] fill_bytes;
  logic [BYTES_W-1:0] fill_bytes_next;
  logic [BYTES_W-1:0] fill_limit;
  logic               filling;
  logic               at_limit;

  assign start = in.start_valid;
  assign beat_fire = in.beat_valid && in.beat_ready;
  assign word_write = beat_fire && (in.beat_bytes != '0);
  assign beat_entry = start ? pkt_wr_idx : fill_idx;
  assign start_words = AVAIL_W'((BYTES_W'(in.start.pay_len) + BYTES_W'(WORD_BYTES - 1)) >> 3);
  assign res_base = start ? start_words : reserve;
  assign unreserved = word_write && (res_base == '0);
  assign res_after = (word_write && (res_base != '0)) ? res_base - AVAIL_W'(1) : res_base;
  assign tail_fire = beat_fire && in.beat_last;

  // Take a starting packet's words from the free count and give back what an ending packet
  // reserved but did not write. The words are negated as the inverted whole words, plus one
  // unless a partial word rounds them up, to keep one carry chain on the length port.
  always_comb begin
    if (start && !tail_fire) begin
      avail_adjust = ~AVAIL_W'(in.start.pay_len >> 3) + AVAIL_W'(in.start.pay_len[2:0] == '0);
    end else if (!start && tail_fire) begin
      avail_adjust = reserve;
    end else begin
      avail_adjust = '0;
    end
  end

  // Offer space to the filter from registers only. A packet that has sent all the bytes it was
  // admitted with can only end with a beat without bytes, which takes no word, so such a beat is
  // taken even when no word is free (the empty tail of a recovered packet that used the last one).
  assign at_limit = filling && (fill_bytes >= fill_limit);
  assign in.beat_ready = (reserve != '0) || (avail != '0) || at_limit;
  assign in.free_bytes = (pkt_count >= (PKT_W + 1)'(PKT_DEPTH - 1)) ? '0 : {avail, 3'b000};

  // Write payload words and boundaries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avail      <= AVAIL_W'(FIFO_WORDS);
      reserve    <= '0;
      wr_word    <= '0;
      pkt_wr_idx <= '0;
      pkt_rd_idx <= '0;
      fill_idx   <= '0;
      pkt_count  <= '0;
    end else begin
      avail <= avail + avail_adjust - AVAIL_W'(unreserved || (word_write && in.beat_last))
          + (release_pkt ? release_words : '0);
      reserve <= tail_fire ? '0 : res_after;
      if (word_write) wr_word <= wr_word + WADDR_W'(1);
      if (start) begin
        pkt_wr_idx <= pkt_wr_idx + PKT_W'(1);
        fill_idx   <= pkt_wr_idx;
      end
      if (release_pkt) pkt_rd_idx <= pkt_rd_idx + PKT_W'(1);
      pkt_count <= pkt_count + (PKT_W + 1)'(start) - (PKT_W + 1)'(release_pkt);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkt_done <= '0;
    end else begin
      if (start) pkt_done[pkt_wr_idx] <= 1'b0;
      if (tail_fire) pkt_done[beat_entry] <= 1'b1;
    end
  end

  // Count bytes of the filling packet
  assign fill_bytes_next = (start ? '0 : fill_bytes) + BYTES_W'(in.beat_bytes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_bytes <= '0;
    end else if (beat_fire) begin
      fill_bytes <= fill_bytes_next;
    end else if (start) begin
      fill_bytes <= '0;
    end
  end

  // Keep the byte limit of the filling packet, its length or else the bytes free at its start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling    <= 1'b0;
      fill_limit <= '0;
    end else begin
      if (start) fill_limit <= (in.start.pay_len != '0) ? BYTES_W'(in.start.pay_len) : in.free_bytes;
      if (tail_fire) filling <= 1'b0;
      else if (start) filling <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pkt_start[pkt_wr_idx] <= wr_word;
      pkt_bytes[pkt_wr_idx] <= '0;
      pkt_error[pkt_wr_idx] <= 1'b0;
    end
    if (beat_fire) begin
      pkt_bytes[beat_entry] <= fill_bytes_next;
      if (in.beat_last) pkt_error[beat_entry] <= in.beat_error;
    end
  end

  // Verdict fields the FIFO acts on
  typedef struct packed {
    action_e            action;
    logic               last;
    feed_t              feed;
    blk_t               handle;
    logic [COUNT_W-1:0] count;
    flags_t             flags;
    len_t               pay_len;
    idx_t               first_idx;
    idx_t               last_idx;
    time_t              ingress_time;
    seq_t               seq;
  } queued_t;

  // Queue verdicts
  verdict_t vq_in;
  queued_t vq_entry;
  logic vq_push;
  logic vq_ready;
  logic vq_stored;
  logic vq_valid;
  logic vq_pop;
  logic vq_bypass;
  queued_t vq_head;
  action_e head_action;
  logic head_last;
  logic [$clog2(VQ_DEPTH + 1)-1:0] vq_count;

  logic [NUM_FEEDS-1:0] verdict_hits;

  // Take the verdict addressed to this source, at most one a cycle
  always_comb begin
    vq_in = verdict.verdict[0];
    for (int f = NUM_FEEDS - 1; f >= 0; f--) begin
      verdict_hits[f] = verdict.valid[f] && (verdict.src[f] == src_index);
      if (verdict_hits[f]) vq_in = verdict.verdict[f];
    end
  end

  assign vq_push = (verdict_hits != '0);

  // Keep only the fields used after the queue
  always_comb begin
    vq_entry.action       = vq_in.action;
    vq_entry.last         = vq_in.last;
    vq_entry.feed         = vq_in.feed;
    vq_entry.handle       = vq_in.handle;
    vq_entry.count        = vq_in.desc.count;
    vq_entry.flags        = vq_in.desc.flags;
    vq_entry.pay_len      = vq_in.desc.pay_len;
    vq_entry.first_idx    = vq_in.desc.first_idx;
    vq_entry.last_idx     = vq_in.desc.last_idx;
    vq_entry.ingress_time = vq_in.desc.ingress_time;
    vq_entry.seq          = vq_in.desc.seq;
  end

  // Act on a verdict in the cycle it arrives when none is queued, and queue it only if it
  // is not finished in that cycle
  assign vq_bypass = vq_push && !vq_stored;
  assign vq_valid = vq_stored || vq_push;
  assign head_action = vq_stored ? vq_head.action : vq_entry.action;
  assign head_last = vq_stored ? vq_head.last : vq_entry.last;

  pfh_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(VQ_DEPTH)
  ) u_verdicts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vq_push && !(vq_bypass && vq_pop)),
      .in_ready (vq_ready),
      .in_data  (vq_entry),
      .out_valid(vq_stored),
      .out_ready(vq_pop && vq_stored),
      .out_data (vq_head),
      .count    (vq_count)
  );

  assign verdict_room.room = vq_ready;

  // Head packet
  logic hp_valid;
  logic [WADDR_W-1:0] hp_start;
  logic [BYTES_W-1:0] hp_bytes;
  logic hp_done;
  logic hp_error;

  assign hp_valid = (pkt_count != '0);
  assign hp_start = pkt_start[pkt_rd_idx];
  assign hp_bytes = pkt_bytes[pkt_rd_idx];
  assign hp_done = pkt_done[pkt_rd_idx];
  assign hp_error = pkt_error[pkt_rd_idx];
  assign release_words = AVAIL_W'((hp_bytes + BYTES_W'(WORD_BYTES - 1)) >> 3);

  // Read engine
  logic [BEAT_W-1:0] beat_k;
  logic issued_last;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic out_error;
  logic out_odd;
  logic [PATH_NB_W-1:0] out_nbytes;
  logic out_ready;
  logic out_fire;
  logic to_store;
  logic to_feed;
  logic out_store;
  logic out_feed;
  logic feed_ok;
  logic stream_act;
  logic [BYTES_W-1:0] beat_base;
  logic [BYTES_W-1:0] beat_end;
  logic is_last;
  logic beat_in;
  logic issue;
  logic drop_done;
  logic [WADDR_W-1:0] rd_word;
  logic [LINE_DW-1:0] even_q;
  logic [LINE_DW-1:0] odd_q;
  logic [PATH_DW-1:0] out_data;

  // Start and drop on the arriving verdict, but drive the read port from the queued one only. A
  // beat is issued a cycle before it is shown, by which time its verdict is queued, so no verdict
  // input reaches an output within the cycle.
  assign to_store = (head_action == ACT_STORE);
  assign to_feed = (head_action == ACT_FEED);
  assign out_store = (vq_head.action == ACT_STORE);
  assign out_feed = (vq_head.action == ACT_FEED);
  assign stream_act = vq_valid && hp_valid && (to_store || to_feed);
  assign beat_base = {beat_k, 4'b0000};
  assign beat_end = beat_base + BYTES_W'(PATH_BYTES);
  assign is_last = hp_done && (hp_bytes <= beat_end);
  assign beat_in = is_last || (hp_bytes >= beat_end);

  always_comb begin
    feed_ok = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (vq_head.feed == FEED_W'(f)) begin
        feed_ok = feedpath.sel_valid[f] && (feedpath.sel_src[f] == src_index) && feedpath.ready[f];
      end
    end
  end

  assign out_ready = out_store ? store_wr.ready : feed_ok;
  assign out_fire = out_valid && out_ready;

  // A stored packet is copied only once its tail is in; a feed read may run behind the writer
  assign issue = stream_act && !issued_last && beat_in && (!to_store || hp_done)
      && (!out_valid || out_fire);

  // Drops free nothing until the tail is written, as the writer still owns the space
  assign drop_done = vq_valid && !(to_store || to_feed) && (!head_last || (hp_valid && hp_done));

  assign vq_pop = drop_done || (out_fire && out_last);
  assign release_pkt = vq_pop && head_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_k      <= '0;
      issued_last <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      if (issue) begin
        beat_k      <= beat_k + BEAT_W'(1);
        issued_last <= is_last;
        out_valid   <= 1'b1;
      end else if (out_fire) begin
        out_valid <= 1'b0;
      end
      if (out_fire && out_last) begin
        beat_k      <= '0;
        issued_last <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      out_first  <= (beat_k == '0);
      out_last   <= is_last;
      out_error  <= is_last && hp_error;
      out_odd    <= rd_word[0];
      out_nbytes <= is_last ? PATH_NB_W'(hp_bytes - beat_base) : PATH_NB_W'(PATH_BYTES);
    end
  end

  // Payload banks of even and odd words
  assign rd_word = hp_start + WADDR_W'({beat_k, 1'b0});

  pfh_ram_1r1w #(
      .WIDTH(LINE_DW),
      .DEPTH(ROWS)
  ) u_even (
      .clk    (clk),
      .wr_en  (word_write && !wr_word[0]),
      .wr_addr(wr_word[WADDR_W-1:1]),
      .wr_data(in.beat_data),
      .rd_en  (issue),
      .rd_addr(rd_word[0] ? ROW_W'(rd_word[WADDR_W-1:1] + ROW_W'(1)) : rd_word[WADDR_W-1:1]),
      .rd_data(even_q)
  );

  pfh_ram_1r1w #(
      .WIDTH(LINE_DW),
      .DEPTH(ROWS)
  ) u_odd (
      .clk    (clk),
      .wr_en  (word_write && wr_word[0]),
      .wr_addr(wr_word[WADDR_W-1:1]),
      .wr_data(in.beat_data),
      .rd_en  (issue),
      .rd_addr(rd_word[WADDR_W-1:1]),
      .rd_data(odd_q)
  );

  // Keep the beat while it waits. The macros drive unknown data after the cycle of a read, so
  // only the first cycle of a beat takes it from the banks. The held copy reloads from the
  // output in every cycle and needs no enable.
  logic               read_fresh;
  logic [PATH_DW-1:0] held_beat;

  assign out_data = read_fresh ? (out_odd ? {even_q, odd_q} : {odd_q, even_q}) : held_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) read_fresh <= 1'b0;
    else read_fresh <= issue;
  end

  always_ff @(posedge clk) begin
    held_beat <= out_data;
  end

  // Store writer port
  always_comb begin
    store_wr.valid = out_valid && out_store;
    store_wr.data = out_data;
    store_wr.nbytes = out_nbytes;
    store_wr.first = out_first;
    store_wr.last = out_last;
    store_wr.error = out_error;
    store_wr.meta = '0;
    store_wr.meta.from_store = 1'b0;
    store_wr.meta.src = src_index;
    store_wr.meta.first_idx = vq_head.first_idx;
    store_wr.meta.last_idx = vq_head.last_idx;
    store_wr.meta.seq = vq_head.seq;
    store_wr.meta.ingress_time = vq_head.ingress_time;
    store_wr.meta.flags = vq_head.flags;
    store_wr.meta.handle = vq_head.handle;
    store_wr.meta.pay_len = vq_head.pay_len;
    store_wr.meta.count = vq_head.count;
  end

  // Feed read port
  always_comb begin
    read_port.valid  = out_valid && out_feed;
    read_port.dest   = vq_head.feed;
    read_port.data   = out_data;
    read_port.nbytes = out_nbytes;
    read_port.first  = out_first;
    read_port.last   = out_last;
    read_port.error  = out_error;
  end

  // Fields of the verdict that the FIFO does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{vq_in.blocks, vq_in.desc.reserved, vq_in.desc.session_tag, vq_in.desc.src,
                           vq_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
