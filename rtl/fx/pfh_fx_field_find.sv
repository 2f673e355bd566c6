// Stop-bit field start lookup

module pfh_fx_field_find
  import pfh_pkg::*;
(
    input  logic [MSG_MAX_BYTES-1:0]      stops,
    input  logic [MSG_MAX_BYTES-1:0][6:0] stops_before,
    input  logic [      MSG_LEN_W:0]      index,
    output logic [    MSG_LEN_W-1:0]      start
);

  localparam logic [MSG_LEN_W-1:0] NO_FIELD = '1;

  logic [MSG_MAX_BYTES-1:0] match;
  logic [MSG_LEN_W-1:0] position;

  // Match the one stop byte with exactly index stops before it
  always_comb begin
    for (int i = 0; i < MSG_MAX_BYTES; i++) begin
      match[i] = stops[i] && (stops_before[i] == index[6:0]);
    end
  end

  // Encode the byte after it, an OR of one-hot terms
  always_comb begin
    position = '0;
    for (int i = 0; i < MSG_MAX_BYTES; i++) begin
      position = position | (match[i] ? MSG_LEN_W'(i + 1) : '0);
    end
  end

  assign start = (index[MSG_LEN_W:7] != '0 || match == '0) ? NO_FIELD : position;

endmodule
