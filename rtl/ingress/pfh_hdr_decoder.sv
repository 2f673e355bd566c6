// Application header decoder

module pfh_hdr_decoder
  import pfh_pkg::*;
#(
    // Kept for the common instance signature
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_SRC   = 9,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS = 4,
    parameter logic        RECOVERY  = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
    input src_t                src,
          pfh_ingress_if.snoop in,
          pfh_cfg_if.unit      cfg,
          pfh_desc_if.decoder  desc,
          pfh_head_if.decoder  head
);

  // One descriptor for every packet the line FIFO can hold, because a lagging line whose packet
  // is deferred behind a long drain must back up into the FIFO without losing frames
  localparam int unsigned QDEPTH = 32;
  localparam int unsigned Q_W = $clog2(QDEPTH);
  localparam int unsigned BEAT_MAX = 15;
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam int unsigned SAT_W = LEN_W + 1;
  localparam int unsigned PROD_W = SAT_W + 8;

  // Arrange the captured field bytes by width and byte order
  /* verilator lint_off UNUSEDSIGNAL */
  // The present bit is decided by the caller, and the offset was used at capture
  function automatic logic [63:0] field_value(logic [63:0] raw, hdr_field_t field);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < 8; i++) begin
      if (field.wide) begin
        value[8*i+:8] = field.big_endian ? raw[8*(7-i)+:8] : raw[8*i+:8];
      end else if (i < 4) begin
        value[8*i+:8] = field.big_endian ? raw[8*(3-i)+:8] : raw[8*i+:8];
      end
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the bytes of a field out of one payload beat
  function automatic logic [63:0] field_bytes(logic [63:0] raw, logic [5:0] offset,
                                              logic [3:0] beat, logic [LINE_DW-1:0] data);
    logic [63:0] bytes;
    logic [ 6:0] position;
    bytes = raw;
    for (int i = 0; i < 8; i++) begin
      position = 7'(offset) + 7'(i);
      if (position[6:3] == beat) bytes[8*i+:8] = data[8*position[2:0]+:8];
    end
    return bytes;
  endfunction

  // Take the completion stamp from the shared cycle count
  cyc_t cycle;

  assign cycle = cfg.cycle;

  // Descriptor queue
  logic       [ QDEPTH-1:0] q_hdr;
  logic       [ QDEPTH-1:0] q_tail;
  logic       [ QDEPTH-1:0] q_err;
  logic       [    Q_W-1:0] q_wr;
  logic       [    Q_W-1:0] q_rd;
  logic       [      Q_W:0] q_count;
  logic                     pop;

  // Packet being received
  logic                     pk_hdr_done;
  logic       [    Q_W-1:0] pk_idx;
  feed_t                    pk_feed;
  logic                     pk_side_b;
  len_t                     pk_len;
  time_t                    pk_time;
  logic       [BYTES_W-1:0] pk_bytes;
  logic       [        3:0] pk_beat;
  logic       [       63:0] raw_session;
  logic       [       63:0] raw_seq;
  logic       [       63:0] raw_count;
  hdr_field_t               cur_session_field;
  hdr_field_t               cur_seq_field;
  hdr_field_t               cur_count_field;
  logic       [        7:0] cur_min_len;
  logic       [       63:0] session_bytes;
  logic       [       63:0] seq_bytes;
  logic       [       63:0] count_bytes;

  logic                     start;
  logic                     beat;
  logic       [    Q_W-1:0] cur_idx;
  feed_t                    cur_feed;
  logic       [BYTES_W-1:0] cur_bytes;
  logic       [        3:0] cur_beat;
  logic                     cur_hdr_done;
  logic       [BYTES_W-1:0] bytes_after;
  logic       [        7:0] cur_hdr_len;
  logic                     complete;
  logic                     beat_done;
  logic                     held_done;
  logic       [        3:0] held_beat;
  logic       [        7:0] hdr_left;
  logic       [        3:0] beat_bytes_now;
  logic       [        3:0] held_bytes_now;
  logic       [        4:0] bytes_in_cycle;
  logic       [    Q_W-1:0] tail_rel;
  logic                     tail_in_queue;

  assign start = in.start_valid;
  assign beat = in.beat_valid && in.beat_ready;
  assign cur_idx = start ? q_wr : pk_idx;
  assign cur_feed = start ? in.start.feed : pk_feed;
  assign cur_bytes = start ? '0 : pk_bytes;
  assign cur_beat = start ? '0 : pk_beat;
  assign cur_hdr_done = start ? 1'b0 : pk_hdr_done;
  assign bytes_after = cur_bytes + BYTES_W'(in.beat_bytes);
  // Select the feed's settings, feed 0 for a feed outside the build
  always_comb begin
    cur_hdr_len = cfg.feed[0].hdr_len;
    cur_session_field = cfg.feed[0].session;
    cur_seq_field = cfg.feed[0].seq;
    cur_count_field = cfg.feed[0].count;
    cur_min_len = cfg.feed[0].min_msg_len;
    for (int f = 1; f < NUM_FEEDS; f++) begin
      if (cur_feed == FEED_W'(f)) begin
        cur_hdr_len = cfg.feed[f].hdr_len;
        cur_session_field = cfg.feed[f].session;
        cur_seq_field = cfg.feed[f].seq;
        cur_count_field = cfg.feed[f].count;
        cur_min_len = cfg.feed[f].min_msg_len;
      end
    end
  end

  // Count the header bytes still missing before this cycle
  // The checks below compare this count with the few bytes of the beat and the held bytes, so
  // that the byte count adders stay off the paths from the filter's ports.
  assign hdr_left = (cur_bytes >= BYTES_W'(cur_hdr_len)) ? '0 : cur_hdr_len - 8'(cur_bytes);

  // The recovery input learns its length only at the tail, so its header completes there
  assign beat_done = beat && (in.beat_last || (!RECOVERY && (8'(in.beat_bytes) >= hdr_left)));

  // Complete a line header from the bytes the filter still holds, so that a pause in the frame or
  // bytes after the datagram never show the head late. A line beat is never refused, so
  // beat_valid stands for a taken beat here and keeps the FIFO's ready out of the field select.
  assign beat_bytes_now = in.beat_valid ? in.beat_bytes : '0;
  assign held_bytes_now = (!RECOVERY && in.held_valid) ? in.held_bytes : '0;
  assign bytes_in_cycle = 5'(beat_bytes_now) + 5'(held_bytes_now);
  assign held_beat = (in.beat_valid && (cur_beat != 4'(BEAT_MAX))) ? cur_beat + 4'd1 : cur_beat;
  assign held_done = !RECOVERY && in.held_valid
      && (in.held_last || (8'(bytes_in_cycle) >= hdr_left));

  assign complete = !cur_hdr_done && (beat_done || held_done);

  // Stamp the port cycle of the beat that held the last header byte, which is the earlier of the
  // two port beats when that byte lies in the low part of a realigned beat
  logic [BYTES_W-1:0] hdr_need;
  logic [        7:0] need_left;
  logic [BYTES_W-1:0] hdr_in_beat;
  logic               hdr_early;
  logic [        7:0] need_after;
  logic [BYTES_W-1:0] hdr_in_held;
  logic               held_early;
  cyc_t               stamp_now;

  always_comb begin
    hdr_need = (cur_hdr_len == '0) ? BYTES_W'(1) : BYTES_W'(cur_hdr_len);
    need_left = (cur_bytes >= hdr_need) ? '0 : 8'(hdr_need - cur_bytes);
    hdr_in_beat = BYTES_W'((8'(in.beat_bytes) < need_left) ? 8'(in.beat_bytes) : need_left);
    hdr_early = (hdr_in_beat != '0) && (hdr_in_beat <= BYTES_W'(in.beat_split));
    need_after = (8'(beat_bytes_now) < need_left) ? need_left - 8'(beat_bytes_now) : '0;
    hdr_in_held = BYTES_W'((8'(held_bytes_now) < need_after) ? 8'(held_bytes_now) : need_after);
    held_early = (hdr_in_held != '0) && (hdr_in_held <= BYTES_W'(in.held_split));
    // The recovery input registers every beat and passes it on in the cycle after the port took it
    if (RECOVERY) stamp_now = cycle - cyc_t'(1);
    else if (beat_done) stamp_now = hdr_early ? in.beat_stamp_early : in.beat_stamp_late;
    else stamp_now = held_early ? in.held_stamp_early : in.held_stamp_late;
  end

  assign tail_rel = cur_idx - q_rd;
  assign tail_in_queue = (Q_W + 1)'(tail_rel) < q_count;

  // Leave reset with the header counted as done, so that the held bytes of a frame seen before its
  // admission complete no header in a decoder that has had no packet yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pk_hdr_done <= 1'b1;
      pk_idx      <= '0;
      pk_bytes    <= '0;
      pk_beat     <= '0;
    end else begin
      if (start) pk_idx <= q_wr;
      if (start || beat || complete) begin
        pk_hdr_done <= cur_hdr_done || complete;
        pk_bytes    <= beat ? bytes_after : cur_bytes;
        pk_beat     <= (beat && (cur_beat != 4'(BEAT_MAX))) ? cur_beat + 4'd1 : cur_beat;
      end
    end
  end

  // Capture the header fields as their bytes pass
  assign session_bytes = field_bytes(raw_session, cur_session_field.offset, cur_beat, in.beat_data);
  assign seq_bytes = field_bytes(raw_seq, cur_seq_field.offset, cur_beat, in.beat_data);
  assign count_bytes = field_bytes(raw_count, cur_count_field.offset, cur_beat, in.beat_data);

  // Add the held bytes for a header that completes from them
  // The count is formed both with and without the beat, and beat_valid picks one only before the
  // multiplier, because the count's path is the longest from the beat ports.
  logic [63:0] session_held;
  logic [63:0] seq_held;
  logic [63:0] count_with_beat;
  logic [63:0] count_without_beat;
  logic [63:0] count_held;

  always_comb begin
    session_held = in.beat_valid ? session_bytes : raw_session;
    seq_held = in.beat_valid ? seq_bytes : raw_seq;
    count_with_beat = count_bytes;
    count_without_beat = raw_count;
    if (!RECOVERY && in.held_valid) begin
      session_held = field_bytes(session_held, cur_session_field.offset, held_beat, in.held_data);
      seq_held = field_bytes(seq_held, cur_seq_field.offset, held_beat, in.held_data);
      count_with_beat = field_bytes(
        count_with_beat,
        cur_count_field.offset,
        (cur_beat != 4'(BEAT_MAX)) ? cur_beat + 4'd1 : cur_beat,
        in.held_data
      );
      count_without_beat =
          field_bytes(count_without_beat, cur_count_field.offset, cur_beat, in.held_data);
    end
    count_held = in.beat_valid ? count_with_beat : count_without_beat;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pk_feed   <= in.start.feed;
      pk_side_b <= in.start.side_b;
      pk_len    <= in.start.pay_len;
      pk_time   <= in.start.ingress_time;
    end
    if (beat) begin
      raw_session <= session_bytes;
      raw_seq     <= seq_bytes;
      raw_count   <= count_bytes;
    end
  end

  // Extract the fields in the cycle the header completes
  // The count saturates past the payload size first, so a narrow multiplier is enough. The
  // saturated product is selected after the multiplier, which sees only the low count bits.
  logic [      63:0] count_now;
  logic [      31:0] value_with_beat;
  logic [      31:0] value_without_beat;
  logic [ LEN_W-1:0] count_low;
  logic              count_over;
  logic [PROD_W-1:0] needed_now;

  always_comb begin
    count_now = field_value(count_held, cur_count_field);
    value_with_beat = 32'(field_value(count_with_beat, cur_count_field));
    value_without_beat = 32'(field_value(count_without_beat, cur_count_field));
    count_low = in.beat_valid ? value_with_beat[LEN_W-1:0] : value_without_beat[LEN_W-1:0];
    count_over = in.beat_valid ? (value_with_beat[31:LEN_W] != '0)
        : (value_without_beat[31:LEN_W] != '0);
    needed_now = count_over ? (PROD_W'(cur_min_len) << LEN_W)
        : PROD_W'(count_low) * PROD_W'(cur_min_len);
  end

  // Register the extracted header
  logic                y_valid;
  logic  [    Q_W-1:0] y_idx;
  logic                y_short;
  feed_t               y_feed;
  logic                y_side_b;
  len_t                y_len;
  time_t               y_time;
  cyc_t                y_stamp;
  logic  [       63:0] y_session;
  logic  [       63:0] y_seq;
  logic  [COUNT_W-1:0] y_count;
  logic  [ PROD_W-1:0] y_needed;
  logic                y_seq_wide;
  logic                y_count_bad;
  logic                y_len_short;
  logic  [  LEN_W-1:0] y_room;
  len_t                len_now;

  assign len_now = RECOVERY ? len_t'(bytes_after) : (start ? in.start.pay_len : pk_len);

  always_ff @(posedge clk) begin
    if (!rst_n) y_valid <= 1'b0;
    else y_valid <= complete;
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      y_idx     <= cur_idx;
      y_short   <= 8'(bytes_in_cycle) < hdr_left;
      y_feed    <= cur_feed;
      y_side_b  <= start ? in.start.side_b : pk_side_b;
      y_len     <= len_now;
      y_time    <= start ? in.start.ingress_time : pk_time;
      y_stamp   <= stamp_now;
      y_session <= cur_session_field.present ? field_value(session_held, cur_session_field) : '0;
      y_seq     <= field_value(seq_held, cur_seq_field);
      y_count   <= count_now[COUNT_W-1:0];
      y_needed  <= needed_now;
    end
  end

  // Sample the feed settings of the length checks once, as the header completes, so that the
  // malformed flag never starts at the configuration registers
  always_ff @(posedge clk) begin
    if (complete) begin
      y_seq_wide  <= cur_seq_field.wide;
      y_count_bad <= cur_count_field.wide && (count_now[63:32] != '0);
      y_len_short <= len_now < LEN_W'(cur_hdr_len);
      y_room      <= len_now - LEN_W'(cur_hdr_len);
    end
  end

  // Check the count against the payload
  pkt_desc_t y_desc;

  always_comb begin
    y_desc = '0;
    y_desc.feed = y_feed;
    y_desc.side_b = y_side_b;
    y_desc.recovery = RECOVERY;
    y_desc.session = y_session;
    y_desc.seq = y_seq;
    y_desc.seq_wide = y_seq_wide;
    y_desc.count = y_count;
    y_desc.pay_len = y_len;
    y_desc.ingress_time = y_time;
    y_desc.stamp = y_stamp;
    y_desc.malformed = y_short || y_len_short || y_count_bad || (y_needed > PROD_W'(y_room));
  end

  // Keep the queue
  always_comb begin
    pop = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (desc.pop_valid[f] && (desc.pop_src[f] == src)) pop = 1'b1;
    end
  end

  logic tail_set;

  assign tail_set = beat && in.beat_last && (start || tail_in_queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_wr    <= '0;
      q_rd    <= '0;
      q_count <= '0;
      q_hdr   <= '0;
      q_tail  <= '0;
      q_err   <= '0;
    end else begin
      if (start) begin
        q_wr <= q_wr + Q_W'(1);
        q_hdr[q_wr] <= 1'b0;
        q_tail[q_wr] <= 1'b0;
        q_err[q_wr] <= 1'b0;
      end
      if (pop) q_rd <= q_rd + Q_W'(1);
      q_count <= q_count + (Q_W + 1)'(start) - (Q_W + 1)'(pop);
      if (tail_set) begin
        q_tail[cur_idx] <= 1'b1;
        q_err[cur_idx]  <= in.beat_error;
      end
      if (y_valid) q_hdr[y_idx] <= 1'b1;
    end
  end

  assign in.desc_room = (q_count < (Q_W + 1)'(QDEPTH));

  // Store the descriptors
  logic      [Q_W-1:0] read_addr;
  pkt_desc_t           read_desc;

  assign read_addr = q_rd + Q_W'(1);

  pfh_ram_1r1w #(
      .WIDTH($bits(pkt_desc_t)),
      .DEPTH(QDEPTH)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (y_valid),
      .wr_addr(y_idx),
      .wr_data(y_desc),
      .rd_en  (1'b1),
      .rd_addr(read_addr),
      .rd_data(read_desc)
  );

  // Hold the head descriptor
  // The RAM always reads the entry behind the head, so the pop from the tracker never
  // reaches the RAM address. After a pop the new head comes from the RAM, or from
  // fresh_desc when it was written on the same edge, and is then held in head_desc.
  logic      from_ram;
  logic      fresh;
  pkt_desc_t fresh_desc;
  pkt_desc_t head_desc;
  pkt_desc_t stored_desc;
  logic      head_bypass;

  assign head_bypass = y_valid && (y_idx == q_rd);
  assign stored_desc = !from_ram ? head_desc : (fresh ? fresh_desc : read_desc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      from_ram <= 1'b0;
      fresh    <= 1'b0;
    end else begin
      from_ram <= pop;
      fresh    <= y_valid && (y_idx == read_addr);
    end
  end

  always_ff @(posedge clk) begin
    head_desc <= head_bypass ? y_desc : stored_desc;
    if (y_valid) fresh_desc <= y_desc;
  end

  // Form the flags of the next head
  // The head flags leave from registers, because the tracker decides on them in the cycle they
  // change. Each flag takes the queue update for the entry at the next read pointer, and a
  // header that completes now counts as done, since the extraction registers show it next cycle.
  logic [Q_W-1:0] next_rd;
  logic [  Q_W:0] next_count;
  logic           next_cleared;
  logic           next_valid;
  logic           next_tail;
  logic           next_error;

  always_comb begin
    next_rd = pop ? q_rd + Q_W'(1) : q_rd;
    next_count = q_count + (Q_W + 1)'(start) - (Q_W + 1)'(pop);
    next_cleared = start && (q_wr == next_rd);
    next_valid = (next_count != '0) && ((complete && (cur_idx == next_rd))
        || (y_valid && (y_idx == next_rd)) || (q_hdr[next_rd] && !next_cleared));
    next_tail = q_tail[next_rd] && !next_cleared;
    next_error = q_err[next_rd] && !next_cleared;
    if (tail_set && (cur_idx == next_rd)) begin
      next_tail  = 1'b1;
      next_error = in.beat_error;
    end
  end

  logic head_valid_q;
  logic head_tail_q;
  logic head_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_tail_q  <= 1'b0;
      head_error_q <= 1'b0;
    end else begin
      head_valid_q <= next_valid;
      head_tail_q  <= next_tail;
      head_error_q <= next_error;
    end
  end

  // Show the oldest packet
  // A descriptor is shown from the extraction registers in the cycle it is written, so the
  // tracker sees a new head one cycle sooner.
  assign head.valid = head_valid_q;
  assign head.desc = head_bypass ? y_desc : stored_desc;
  assign head.tail_done = head_tail_q;
  assign head.frame_error = head_error_q;

  // Show the packet behind the head once the RAM read of its entry is settled, that is once its
  // header was complete a cycle ago and no pop has moved the read address since
  logic behind_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) behind_ready <= 1'b0;
    else behind_ready <= (q_count > (Q_W + 1)'(1)) && q_hdr[read_addr] && !pop;
  end

  assign head.next_valid = behind_ready;
  assign head.next_feed  = read_desc.feed;
  assign head.next_stamp = read_desc.stamp;

endmodule
