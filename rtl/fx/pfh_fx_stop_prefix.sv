// Stop-bit counts before each message byte

module pfh_fx_stop_prefix
  import pfh_pkg::*;
(
    input  logic [MSG_MAX_BYTES-1:0]      stops,
    output logic [MSG_MAX_BYTES-1:0][6:0] stops_before,
    output logic [    MSG_LEN_W-1:0]      total
);

  localparam int unsigned LEVELS = $clog2(MSG_MAX_BYTES);

  logic [MSG_MAX_BYTES-1:0][MSG_LEN_W-1:0] running;

  // Sklansky prefix sum, each level adds the last count of the block to its left
  always_comb begin
    for (int i = 0; i < MSG_MAX_BYTES; i++) begin
      running[i] = MSG_LEN_W'(stops[i]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < MSG_MAX_BYTES; i++) begin
        if (((i >> level) & 1) == 1) begin
          running[i] = running[i] + running[((i>>level)<<level)-1];
        end
      end
    end
  end

  // Shift to an exclusive count
  always_comb begin
    stops_before[0] = '0;
    for (int i = 1; i < MSG_MAX_BYTES; i++) begin
      stops_before[i] = running[i-1][6:0];
    end
    total = running[MSG_MAX_BYTES-1];
  end

endmodule
