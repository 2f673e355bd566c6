// Line FIFO checker

module pfh_line_fifo_chk
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS = 4,
    parameter int unsigned PKT_DEPTH = 32,
    parameter int unsigned AVAIL_W   = 10,
    parameter int unsigned PKT_W     = 5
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

    // Verdicts
    input logic                 vq_ready,
    input logic [NUM_FEEDS-1:0] verdict_hits,
    input logic                 vq_stored,

    // Read port
    input logic                       out_valid,
    input logic                       out_ready,
    input logic       [  PATH_DW-1:0] out_data,
    input logic       [PATH_NB_W-1:0] out_nbytes,
    input logic                       out_first,
    input logic                       out_last,
    input logic                       out_error,
    input logic                       to_store,
    input feed_t                      dest,
    input path_meta_t                 meta
);

  localparam int unsigned FIFO_WORDS = FIFO_BYTES / (LINE_DW / 8);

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
    held          <= out_valid && !out_ready;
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

endmodule

bind pfh_line_fifo pfh_line_fifo_chk #(
    .NUM_FEEDS(NUM_FEEDS),
    .PKT_DEPTH(PKT_DEPTH),
    .AVAIL_W  (AVAIL_W),
    .PKT_W    (PKT_W)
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
    .vq_ready    (vq_ready),
    .verdict_hits(verdict_hits),
    .vq_stored   (vq_stored),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .out_nbytes  (out_nbytes),
    .out_first   (out_first),
    .out_last    (out_last),
    .out_error   (out_error),
    .to_store    (to_store),
    .dest        (head.feed),
    .meta        (store_wr.meta)
);
