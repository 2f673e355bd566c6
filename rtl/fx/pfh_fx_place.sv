// Record body placement

module pfh_fx_place
  import pfh_pkg::*;
(
    input  logic [          63:0] value,
    input  logic [           5:0] dest,
    input  logic [           2:0] width_m1,
    output logic [          63:0] lanes,
    output logic [BODY_BYTES-1:0] enable
);

  logic [6:0] last;

  // Rotate the value so that byte k sits in lane (dest + k) mod 8. Body byte j then reads
  // lane j mod 8, and only the enables depend on the destination.
  always_comb begin
    lanes = value;
    if (dest[0]) lanes = {lanes[55:0], lanes[63:56]};
    if (dest[1]) lanes = {lanes[47:0], lanes[63:48]};
    if (dest[2]) lanes = {lanes[31:0], lanes[63:32]};
  end

  // Enable the bytes from dest to dest + width
  always_comb begin
    last = 7'(dest) + 7'(width_m1);
    for (int j = 0; j < BODY_BYTES; j++) begin
      enable[j] = (7'(j) >= 7'(dest)) && (7'(j) <= last);
    end
  end

endmodule
