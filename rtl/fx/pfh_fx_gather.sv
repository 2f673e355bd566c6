// Message window gather

module pfh_fx_gather
  import pfh_pkg::*;
#(
    parameter int unsigned OUT_BYTES = 9
) (
    input  logic [     MSG_DW-1:0] data,
    input  logic [  MSG_LEN_W-1:0] len,
    input  logic [    MSG_LEN_W:0] addr,
    output logic [OUT_BYTES*8-1:0] out_data,
    output logic [  OUT_BYTES-1:0] out_in_msg
);

  localparam int unsigned SHIFT_W = $clog2(MSG_MAX_BYTES);

  logic [MSG_DW-1:0] lanes;
  logic [MSG_LEN_W+1:0] room;

  // Shift byte lanes toward lane 0, largest step first so unused lanes prune away. Bytes
  // past the message end are left as they are, because every decoder masks them.
  always_comb begin
    lanes = data;
    for (int level = SHIFT_W - 1; level >= 0; level--) begin
      if (addr[level]) lanes = lanes >> (8 << level);
    end
    out_data = lanes[OUT_BYTES*8-1:0];
  end

  // Mark the bytes before the message end
  always_comb begin
    room = (MSG_LEN_W + 2)'(len) - (MSG_LEN_W + 2)'(addr);
    for (int k = 0; k < OUT_BYTES; k++) begin
      out_in_msg[k] = !room[MSG_LEN_W+1] && (room[MSG_LEN_W:0] > (MSG_LEN_W + 1)'(k));
    end
  end

endmodule
