// Record body placement

module pfh_fx_place
  import pfh_pkg::*;
(
    input  logic [          63:0] value,
    input  logic [           5:0] dest,
    input  logic [           2:0] width_m1,
    output logic [    BODY_W-1:0] bytes,
    output logic [BODY_BYTES-1:0] enable
);

  logic [63:0] rotated;
  logic [ 6:0] last;

  // Rotate the value so that byte k sits in lane (dest + k) mod 8. Every body byte then
  // reads the lane of its own index, and only the enables depend on the destination.
  always_comb begin
    rotated = (value << (8 * dest[2:0])) | (value >> (64 - 8 * dest[2:0]));
    for (int j = 0; j < BODY_BYTES; j++) begin
      bytes[8*j+:8] = rotated[8*(j%8)+:8];
    end
  end

  // Enable the bytes from dest to dest + width
  always_comb begin
    last = 7'(dest) + 7'(width_m1);
    for (int j = 0; j < BODY_BYTES; j++) begin
      enable[j] = (7'(j) >= 7'(dest)) && (7'(j) <= last);
    end
  end

endmodule
