// Byte-mode field decode

module pfh_fx_bytes (
    input  logic [63:0] bytes,
    input  logic [ 7:0] in_msg,
    input  logic [ 2:0] width_m1,
    input  logic        big_endian,
    input  logic        sign,
    output logic [63:0] value,
    output logic        negative,
    output logic        error
);

  logic [63:0] reversed;
  logic [63:0] ordered;
  logic [63:0] low_mask;
  logic        top_bit;

  // Put the first byte last for big-endian fields
  always_comb begin
    for (int k = 0; k < 8; k++) begin
      reversed[8*k+:8] = bytes[8*(7-k)+:8];
    end
    ordered = big_endian ? (reversed >> (8 * (7 - int'(width_m1)))) : bytes;
  end

  // Extend from the top byte of the field
  always_comb begin
    low_mask = '1;
    for (int k = 0; k < 8; k++) begin
      if (k > int'(width_m1)) low_mask[8*k+:8] = '0;
    end
    top_bit = ordered[8*int'(width_m1)+7];
    error = !in_msg[width_m1];
    negative = sign && top_bit && !error;
    if (error) begin
      value = '0;
    end else if (negative) begin
      value = ordered | ~low_mask;
    end else begin
      value = ordered & low_mask;
    end
  end

endmodule
