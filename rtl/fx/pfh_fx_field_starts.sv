// Stop-bit field start table

module pfh_fx_field_starts
  import pfh_pkg::*;
(
    input  logic [MSG_MAX_BYTES-1:0]                stops,
    input  logic [MSG_MAX_BYTES-1:0][          6:0] stops_before,
    output logic [MSG_MAX_BYTES-1:0][MSG_LEN_W-1:0] starts
);

  localparam int unsigned LEVELS = $clog2(MSG_MAX_BYTES);
  localparam logic [MSG_LEN_W-1:0] NO_FIELD = '1;

  logic [MSG_MAX_BYTES-1:0]                present;
  logic [MSG_MAX_BYTES-1:0][MSG_LEN_W-1:0] position;
  logic [MSG_MAX_BYTES-1:0][          6:0] distance;
  logic [MSG_MAX_BYTES-1:0]                next_present;
  logic [MSG_MAX_BYTES-1:0][MSG_LEN_W-1:0] next_position;
  logic [MSG_MAX_BYTES-1:0][          6:0] next_distance;

  // Compact the byte after each stop toward entry 0. Each entry moves left by the
  // number of non-stop bytes before it, one distance bit per level from the lowest,
  // and monotone moves like these never collide.
  always_comb begin
    for (int i = 0; i < MSG_MAX_BYTES; i++) begin
      present[i]  = stops[i];
      position[i] = MSG_LEN_W'(i + 1);
      distance[i] = 7'(i) - stops_before[i];
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < MSG_MAX_BYTES; i++) begin
        if (i + (1 << level) < MSG_MAX_BYTES && present[i+(1<<level)] &&
            distance[i+(1<<level)][level]) begin
          next_present[i]  = 1'b1;
          next_position[i] = position[i+(1<<level)];
          next_distance[i] = distance[i+(1<<level)];
        end else begin
          next_present[i]  = present[i] && !distance[i][level];
          next_position[i] = position[i];
          next_distance[i] = distance[i];
        end
      end
      present  = next_present;
      position = next_position;
      distance = next_distance;
    end
    for (int t = 0; t < MSG_MAX_BYTES; t++) begin
      starts[t] = present[t] ? position[t] : NO_FIELD;
    end
  end

endmodule
