// Header decoder checker

module pfh_hdr_decoder_chk
  import pfh_pkg::*;
#(
    parameter int unsigned QDEPTH = 16,
    parameter int unsigned Q_W    = 4
) (
    input logic clk,
    input logic rst_n,

    // Snooped stream
    input logic start,
    input logic beat,
    input logic beat_last,
    input logic held_complete,

    // Descriptor queue
    input logic                   desc_room,
    input logic      [     Q_W:0] q_count,
    input logic      [QDEPTH-1:0] q_hdr,
    input logic      [QDEPTH-1:0] q_tail,
    input logic      [QDEPTH-1:0] q_err,
    input logic                   head_valid,
    input logic                   head_tail_done,
    input logic                   head_frame_error,
    input cyc_t                   head_stamp,
    input pkt_desc_t              head_desc,
    input logic                   pop,
    input logic      [   Q_W-1:0] q_rd,
    input logic                   y_valid,
    input logic      [   Q_W-1:0] y_idx,
    input pkt_desc_t              y_desc
);

  // Follow the stream and the order in which headers complete
  logic           in_packet;
  logic [Q_W-1:0] next_done;
  logic           popped;
  cyc_t           last_stamp;
  cyc_t           stamp_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      next_done <= '0;
      popped    <= 1'b0;
    end else begin
      if (start) in_packet <= 1'b1;
      if (beat && beat_last) in_packet <= 1'b0;
      if (y_valid) next_done <= next_done + Q_W'(1);
      if (pop) popped <= 1'b1;
    end
    if (pop) last_stamp <= head_stamp;
  end

  assign stamp_step = head_stamp - last_stamp;

  // The queue never overflows or underflows
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count <= (Q_W + 1)'(QDEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> q_count < (Q_W + 1)'(QDEPTH));

  a_room_matches :
  assert property (@(posedge clk) disable iff (!rst_n) desc_room == (q_count < (Q_W + 1)'(QDEPTH)));

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // Beats belong to a started packet
  a_beat_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> in_packet || start);

  // Held bytes complete only the header of a started packet, never one of a frame not yet admitted
  a_held_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) held_complete |-> in_packet || start);

  a_start_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !in_packet);

  // Headers complete in arrival order, and heads leave in that order
  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) y_valid |-> y_idx == next_done);

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && popped |-> !stamp_step[CYC_W-1]);

  a_head_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> q_count != '0);

  // The registered head flags match the queue entry at the read pointer
  a_head_valid_reg :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid == ((q_count != '0) && (q_hdr[q_rd] || (y_valid && (y_idx == q_rd)))));

  a_head_tail_reg :
  assert property (@(posedge clk) disable iff (!rst_n) head_tail_done == q_tail[q_rd]);

  a_head_error_reg :
  assert property (@(posedge clk) disable iff (!rst_n) head_frame_error == q_err[q_rd]);

  // Keep every written descriptor in flops
  pkt_desc_t written[QDEPTH];

  always_ff @(posedge clk) begin
    if (y_valid) written[y_idx] <= y_desc;
  end

  // The head shows the descriptor written for its entry
  a_head_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !(y_valid && y_idx == q_rd) |-> head_desc == written[q_rd]);

  a_head_desc_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      y_valid && y_idx == q_rd |-> head_desc == y_desc);

  // A head shown from the extraction stays the same head once it is in the queue
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !pop |=> head_valid && $stable(
      head_stamp
  ));

endmodule

bind pfh_hdr_decoder pfh_hdr_decoder_chk #(
    .QDEPTH(QDEPTH),
    .Q_W   (Q_W)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .beat            (beat),
    .beat_last       (in.beat_last),
    .held_complete   (complete && !beat_done),
    .desc_room       (in.desc_room),
    .q_count         (q_count),
    .q_hdr           (q_hdr),
    .q_tail          (q_tail),
    .q_err           (q_err),
    .head_valid      (head.valid),
    .head_tail_done  (head.tail_done),
    .head_frame_error(head.frame_error),
    .head_stamp      (head.desc.stamp),
    .head_desc       (head.desc),
    .pop             (pop),
    .q_rd            (q_rd),
    .y_valid         (y_valid),
    .y_idx           (y_idx),
    .y_desc          (y_desc)
);
