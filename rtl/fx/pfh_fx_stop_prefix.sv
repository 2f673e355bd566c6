// Stop-bit counts before each message byte

module pfh_fx_stop_prefix
  import pfh_pkg::*;
(
    input  logic [MSG_MAX_BYTES-1:0]      stops,
    output logic [MSG_MAX_BYTES-1:0][6:0] stops_before,
    output logic [    MSG_LEN_W-1:0]      total
);

  localparam int unsigned LEVELS = $clog2(MSG_MAX_BYTES);

  logic [LEVELS:0][MSG_MAX_BYTES-1:0][MSG_LEN_W-1:0] running;

  for (genvar i = 0; i < MSG_MAX_BYTES; i++) begin : g_leaf
    assign running[0][i] = MSG_LEN_W'(stops[i]);
  end

  // Sklansky prefix sum, each level adds the last count of the block to its left. A count
  // at level l covers at most 2^l bytes, so each adder is only l + 2 bits wide.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar i = 0; i < MSG_MAX_BYTES; i++) begin : g_node
      if (((i >> level) & 1) == 1) begin : g_add
        localparam int unsigned LEFT = ((i >> level) << level) - 1;
        assign running[level+1][i] = MSG_LEN_W'({1'b0, running[level][i][level:0]} +
                                                 {1'b0, running[level][LEFT][level:0]});
      end else begin : g_pass
        assign running[level+1][i] = running[level][i];
      end
    end
  end

  // Shift to an exclusive count
  always_comb begin
    stops_before[0] = '0;
    for (int i = 1; i < MSG_MAX_BYTES; i++) begin
      stops_before[i] = running[LEVELS][i-1][6:0];
    end
    total = running[LEVELS][MSG_MAX_BYTES-1];
  end

endmodule
