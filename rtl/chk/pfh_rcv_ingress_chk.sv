// Recovered-packet input checker

module pfh_rcv_ingress_chk
  import pfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       beat_valid,
    input logic       beat_take,
    input logic       skid_ready,
    input logic       out_beat_fire,
    input logic [3:0] out_beat_bytes,
    input logic       out_beat_last
);

  localparam int unsigned RCV_MAX_BYTES = 2048;
  localparam int unsigned BYTES_W = $clog2(RCV_MAX_BYTES + 1) + 1;

  // Every beat the port took is passed on in the next cycle, which the recovery decoder's header
  // stamp relies on, so the second skid entry stays empty
  a_beat_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_take);

  a_skid_empty :
  assert property (@(posedge clk) disable iff (!rst_n) skid_ready);

  // Never pass on more payload than a recovered packet may carry
  logic [BYTES_W-1:0] sent;

  always_ff @(posedge clk) begin
    if (!rst_n) sent <= '0;
    else if (out_beat_fire) sent <= out_beat_last ? '0 : sent + BYTES_W'(out_beat_bytes);
  end

  a_payload_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_beat_fire |-> sent + BYTES_W'(out_beat_bytes) <= BYTES_W'(RCV_MAX_BYTES));

endmodule

bind pfh_rcv_ingress pfh_rcv_ingress_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_valid    (beat_valid),
    .beat_take     (beat_take),
    .skid_ready    (skid_ready),
    .out_beat_fire (out.beat_valid && out.beat_ready),
    .out_beat_bytes(out.beat_bytes),
    .out_beat_last (out.beat_last)
);
