// Line FIFO checker

module pfh_line_fifo_chk
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS  = 4,
    parameter int unsigned FIFO_WORDS = 512,
    parameter int unsigned PKT_DEPTH  = 32,
    parameter int unsigned AVAIL_W    = 10,
    parameter int unsigned PKT_W      = 5
) (
    input logic clk,
    input logic rst_n,

    // Space and boundaries
    input logic               start,
    input logic               word_write,
    input logic               beat_fire,
    input logic               beat_last,
    input logic               unreserved,
    input logic [AVAIL_W-1:0] avail,
    input logic [AVAIL_W-1:0] reserve,
    input logic [AVAIL_W-1:0] start_words,
    input logic [    PKT_W:0] pkt_count,
    input logic               release_pkt,
    input logic               hp_done,
    input len_t               pay_len,
    input logic [    LEN_W:0] free_bytes,

    // Payload beats
    input logic               beat_valid,
    input logic               beat_ready,
    input logic [LINE_DW-1:0] beat_data,
    input logic [        3:0] beat_bytes,
    input logic               beat_error,

    // Verdicts
    input logic                    vq_ready,
    input logic    [NUM_FEEDS-1:0] verdict_hits,
    input logic                    vq_stored,
    input logic                    vq_push,
    input action_e                 push_action,
    input logic                    push_last,

    // Read port
    input logic                       out_valid,
    input logic                       out_ready,
    input logic       [  PATH_DW-1:0] out_data,
    input logic       [PATH_NB_W-1:0] out_nbytes,
    input logic                       out_first,
    input logic                       out_last,
    input logic                       out_error,
    input logic                       to_store,
    input logic                       store_valid,
    input logic                       feed_valid,
    input feed_t                      dest,
    input path_meta_t                 meta
);

  // Sample the read port for the stability checks
  logic                       held;
  logic       [  PATH_DW-1:0] data_before;
  logic       [PATH_NB_W-1:0] nbytes_before;
  logic                       first_before;
  logic                       last_before;
  logic                       error_before;
  logic                       store_before;
  feed_t                      dest_before;
  path_meta_t                 meta_before;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else held <= out_valid && !out_ready;
  end

  always_ff @(posedge clk) begin
    data_before   <= out_data;
    nbytes_before <= out_nbytes;
    first_before  <= out_first;
    last_before   <= out_last;
    error_before  <= out_error;
    store_before  <= to_store;
    dest_before   <= dest;
    meta_before   <= meta;
  end

  // Space never overflows or underflows
  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) avail + reserve <= AVAIL_W'(FIFO_WORDS));

  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_words <= avail);

  a_write_has_space :
  assert property (@(posedge clk) disable iff (!rst_n) unreserved |-> avail != '0);

  a_write_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) word_write |-> pkt_count != '0 || start);

  // Packet boundaries never overflow or underflow
  a_pkt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_count <= (PKT_W + 1)'(PKT_DEPTH));

  a_pkt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> pkt_count < (PKT_W + 1)'(PKT_DEPTH));

  a_release_done :
  assert property (@(posedge clk) disable iff (!rst_n) release_pkt |-> pkt_count != '0 && hp_done);

  a_tail_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && beat_last |-> pkt_count != '0 || start);

  // Verdicts arrive one at a time and only with room
  a_verdict_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(verdict_hits));

  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_hits != '0 |-> vq_ready);

  // A verdict acted on in its arrival cycle is queued before its first beat leaves
  a_beat_verdict_queued :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> vq_stored);

  // A read beat stays put until taken
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      held |-> out_valid && out_data == data_before && out_nbytes == nbytes_before &&
      out_first == first_before && out_last == last_before && out_error == error_before &&
      to_store == store_before && dest == dest_before && meta == meta_before);

  // Every beat but the last carries 16 bytes
  a_read_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_last ? out_nbytes <= PATH_NB_W'(PATH_BYTES) :
      out_nbytes == PATH_NB_W'(PATH_BYTES)));

  a_read_error_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_error |-> out_last);

  // Take every payload beat within the admitted length at once, so a line is never held back.
  // A packet admitted with no length (recovery) may take as many bytes as were free. No source
  // sends more, because ready stays up for a packet that has reached its limit.
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam int unsigned COUNT_W = 8;

  logic               reserved;
  logic [BYTES_W-1:0] sent;
  logic [BYTES_W-1:0] limit;
  logic [BYTES_W-1:0] beat_sent;
  logic [BYTES_W-1:0] beat_limit;
  logic [COUNT_W-1:0] words_in;
  logic [COUNT_W-1:0] beat_word;
  logic               beat_owed;

  assign beat_sent = start ? '0 : sent;
  assign beat_word = start ? '0 : words_in;
  assign beat_limit = !start ? limit : (pay_len != '0) ? BYTES_W'(pay_len) : BYTES_W'(free_bytes);
  assign beat_owed = beat_valid && (beat_sent + BYTES_W'(beat_bytes) <= beat_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= 1'b0;
      sent     <= '0;
      limit    <= '0;
      words_in <= '0;
    end else begin
      if (start) begin
        reserved <= pay_len != '0;
        limit    <= beat_limit;
        sent     <= '0;
        words_in <= '0;
      end
      if (beat_fire) begin
        sent     <= beat_sent + BYTES_W'(beat_bytes);
        words_in <= beat_word + COUNT_W'(beat_bytes != '0);
      end
    end
  end

  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_owed |-> beat_ready);

  a_beat_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_owed);

  // Return all space once no packet is held
  a_space_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_count == '0 |-> avail == AVAIL_W'(FIFO_WORDS) && reserve == '0);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_valid && feed_valid));

  // Count packets, final verdicts and reads, in order
  logic [COUNT_W-1:0] started;
  logic [COUNT_W-1:0] filling;
  logic [COUNT_W-1:0] decided;
  logic [COUNT_W-1:0] streams_issued;
  logic [COUNT_W-1:0] streams_done;
  logic [COUNT_W-1:0] beats_out;
  logic [BYTES_W-1:0] bytes_out;
  logic [COUNT_W-1:0] beat_packet;
  logic               push_stream;
  logic               out_fire;

  assign beat_packet = start ? started : filling;
  assign push_stream = vq_push && (push_action == ACT_STORE || push_action == ACT_FEED);
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started        <= '0;
      filling        <= '0;
      decided        <= '0;
      streams_issued <= '0;
      streams_done   <= '0;
      beats_out      <= '0;
      bytes_out      <= '0;
    end else begin
      if (start) begin
        started <= started + 1'b1;
        filling <= started;
      end
      if (vq_push && push_last) decided <= decided + 1'b1;
      if (push_stream) streams_issued <= streams_issued + 1'b1;
      if (out_fire) begin
        beats_out <= out_last ? '0 : beats_out + 1'b1;
        bytes_out <= out_last ? '0 : bytes_out + BYTES_W'(out_nbytes);
        if (out_last) streams_done <= streams_done + 1'b1;
      end
    end
  end

  // Read only for a store or feed verdict, never for a drop
  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> streams_done != streams_issued);

  // Follow one packet at a time, with one of its words and its first read, picked by an LFSR.
  // A packet is let go once its read ends or its final verdict is a drop with no read queued.
  logic [       15:0] lfsr;
  logic               packet_armed;
  logic [COUNT_W-1:0] tracked_packet;
  logic               word_armed;
  logic [COUNT_W-1:0] tracked_word;
  logic [LINE_DW-1:0] tracked_data;
  logic [        3:0] tracked_bytes;
  logic [BYTES_W-1:0] tracked_total;
  logic               tracked_done;
  logic               tracked_error;
  logic               stream_armed;
  logic [COUNT_W-1:0] tracked_stream;
  logic               packet_pick;
  logic               beat_tracked;
  logic               stream_now;
  logic               word_now;
  logic               let_go;

  assign packet_pick = start && !packet_armed && lfsr[0];
  assign beat_tracked = packet_pick || (packet_armed && beat_packet == tracked_packet);
  assign stream_now = stream_armed && streams_done == tracked_stream;
  assign word_now = stream_now && word_armed && beats_out == (tracked_word >> 1);
  assign let_go = (stream_now && out_fire && out_last) ||
      (packet_armed && !stream_armed && vq_push && push_last && !push_stream &&
       decided == tracked_packet);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr          <= 16'hACE1;
      packet_armed  <= 1'b0;
      word_armed    <= 1'b0;
      stream_armed  <= 1'b0;
      tracked_total <= '0;
      tracked_done  <= 1'b0;
      tracked_error <= 1'b0;
    end else begin
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      if (packet_pick) begin
        packet_armed   <= 1'b1;
        tracked_packet <= started;
        tracked_total  <= '0;
        tracked_done   <= 1'b0;
      end
      if (beat_fire && beat_tracked) begin
        tracked_total <= beat_sent + BYTES_W'(beat_bytes);
        if (beat_last) begin
          tracked_done  <= 1'b1;
          tracked_error <= beat_error;
        end
        if (lfsr[1] && !word_armed && beat_bytes != '0) begin
          word_armed    <= 1'b1;
          tracked_word  <= beat_word;
          tracked_data  <= beat_data;
          tracked_bytes <= beat_bytes;
        end
      end
      if (push_stream && packet_armed && decided == tracked_packet && !stream_armed) begin
        stream_armed   <= 1'b1;
        tracked_stream <= streams_issued;
      end
      if (let_go) begin
        packet_armed <= 1'b0;
        word_armed   <= 1'b0;
        stream_armed <= 1'b0;
      end
    end
  end

  // Take each word out of its own packet and place, in order
  logic [LINE_DW-1:0] word_out;
  logic [LINE_DW-1:0] byte_mask;

  assign word_out = tracked_word[0] ? out_data[PATH_DW-1:LINE_DW] : out_data[LINE_DW-1:0];

  always_comb begin
    byte_mask = '0;
    for (int k = 0; k < LINE_DW / 8; k++) begin
      if (4'(k) < tracked_bytes) byte_mask[8*k+:8] = 8'hff;
    end
  end

  a_word_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && word_now |-> (word_out & byte_mask) == (tracked_data & byte_mask));

  a_word_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && word_now |-> 32'(out_nbytes) >= 32'(tracked_word[0]) * 8 + 32'(tracked_bytes));

  // Deliver every byte of the packet in each read of it, with its error flag, and nothing more
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && stream_now |-> bytes_out + BYTES_W'(out_nbytes) <= tracked_total);

  a_read_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && stream_now && out_last |->
      tracked_done && bytes_out + BYTES_W'(out_nbytes) == tracked_total &&
      out_error == tracked_error);

  a_read_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && stream_now |-> out_first == (beats_out == '0));

endmodule

bind pfh_line_fifo pfh_line_fifo_chk #(
    .NUM_FEEDS (NUM_FEEDS),
    .FIFO_WORDS(FIFO_WORDS),
    .PKT_DEPTH (PKT_DEPTH),
    .AVAIL_W   (AVAIL_W),
    .PKT_W     (PKT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .word_write  (word_write),
    .beat_fire   (beat_fire),
    .beat_last   (in.beat_last),
    .unreserved  (unreserved),
    .avail       (avail),
    .reserve     (reserve),
    .start_words (start_words),
    .pkt_count   (pkt_count),
    .release_pkt (release_pkt),
    .hp_done     (hp_done),
    .pay_len     (in.start.pay_len),
    .free_bytes  (in.free_bytes),
    .beat_valid  (in.beat_valid),
    .beat_ready  (in.beat_ready),
    .beat_data   (in.beat_data),
    .beat_bytes  (in.beat_bytes),
    .beat_error  (in.beat_error),
    .vq_ready    (vq_ready),
    .verdict_hits(verdict_hits),
    .vq_stored   (vq_stored),
    .vq_push     (vq_push),
    .push_action (vq_in.action),
    .push_last   (vq_in.last),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .out_nbytes  (out_nbytes),
    .out_first   (out_first),
    .out_last    (out_last),
    .out_error   (out_error),
    .to_store    (out_store),
    .store_valid (store_wr.valid),
    .feed_valid  (read_port.valid),
    .dest        (read_port.dest),
    .meta        (store_wr.meta)
);
