// Ingress filter checker

module pfh_ingress_filter_chk
  import pfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit ports
    input logic                 s_tready,
          pfh_ingress_if.filter out,
    input logic                 count_packet,
    input logic                 count_dropped,
    input logic                 count_malformed,

    // Realigner
    input logic pay_active,
    input logic fin_valid,
    input logic beat_a,
    input logic fin_new_out,
    input logic fin_held_out
);

  // Track the packet on the FIFO side
  logic           in_packet;
  logic [LEN_W:0] free_before;
  logic           room_before;
  logic [LEN_W:0] need;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else begin
      if (out.start_valid) in_packet <= 1'b1;
      if (out.beat_valid && out.beat_last) in_packet <= 1'b0;
    end
    free_before <= out.free_bytes;
    room_before <= out.desc_room;
  end

  assign need = (LEN_W + 1)'(((LEN_W + 1)'(out.start.pay_len) + (LEN_W + 1)'(7)) & ~(LEN_W + 1)'(7));

  // The line is never held off outside reset
  a_tready_outside_reset :
  assert property (@(posedge clk) rst_n |-> s_tready);

  // Packets open with a start and close with a last beat
  a_start_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) out.start_valid |-> !in_packet);

  a_beat_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.beat_valid |-> in_packet || out.start_valid);

  // Admission leaves room for the whole payload and a descriptor
  a_admit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.start_valid |-> need <= free_before && room_before);

  // The FIFO always takes a line beat, so no beat waits
  a_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) out.beat_valid |-> out.beat_ready);

  a_beat_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.beat_valid |-> (out.beat_last ? out.beat_bytes <= 4'd8 : out.beat_bytes == 4'd8));

  a_error_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.beat_valid && out.beat_error |-> out.beat_last);

  // One output beat a cycle and a held final beat only after the payload
  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {beat_a, fin_new_out, fin_held_out}
  ));

  a_final_after_payload :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> !pay_active);

  // Dropped and malformed never count the same frame twice
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(count_dropped && (count_malformed || count_packet)));

endmodule

bind pfh_ingress_filter pfh_ingress_filter_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_tready       (s_tready),
    .out            (out),
    .count_packet   (cnt.events[CNT_PACKETS]),
    .count_dropped  (cnt.events[CNT_DROPPED]),
    .count_malformed(cnt.events[CNT_MALFORMED]),
    .pay_active     (u_realign.pay_active),
    .fin_valid      (u_realign.fin_valid),
    .beat_a         (u_realign.beat_a),
    .fin_new_out    (u_realign.fin_new_out),
    .fin_held_out   (u_realign.fin_held_out)
);
