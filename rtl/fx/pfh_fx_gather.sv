// Message window gather

module pfh_fx_gather
  import pfh_pkg::*;
#(
    parameter int unsigned OUT_BYTES = 9
) (
    input  logic [       MSG_DW-1:0] data,
    input  logic [MSG_MAX_BYTES-1:0] in_msg,
    input  logic [      MSG_LEN_W:0] addr,
    output logic [  OUT_BYTES*8-1:0] out_data,
    output logic [    OUT_BYTES-1:0] out_in_msg
);

  localparam int unsigned LANE_W = 9;
  localparam int unsigned SHIFT_W = $clog2(MSG_MAX_BYTES);

  logic [MSG_MAX_BYTES*LANE_W-1:0] lanes;

  // Shift byte lanes toward lane 0, largest step first so unused lanes prune away
  always_comb begin
    for (int i = 0; i < MSG_MAX_BYTES; i++) begin
      lanes[LANE_W*i+:LANE_W] = {in_msg[i], data[8*i+:8]};
    end
    for (int level = SHIFT_W - 1; level >= 0; level--) begin
      if (addr[level]) lanes = lanes >> (LANE_W << level);
    end
  end

  // Read nothing past the buffer
  always_comb begin
    for (int k = 0; k < OUT_BYTES; k++) begin
      if (addr[MSG_LEN_W:SHIFT_W] != '0) begin
        out_data[8*k+:8] = '0;
        out_in_msg[k] = 1'b0;
      end else begin
        out_data[8*k+:8] = lanes[LANE_W*k+:8];
        out_in_msg[k] = lanes[LANE_W*k+8];
      end
    end
  end

endmodule
