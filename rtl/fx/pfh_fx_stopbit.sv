// Stop-bit integer decode

module pfh_fx_stopbit (
    input  logic [71:0] bytes,
    input  logic [ 8:0] in_msg,
    input  logic        sign,
    output logic [63:0] value,
    output logic        negative,
    output logic [ 3:0] count,
    output logic        error
);

  localparam int unsigned MAX_BYTES = 9;

  logic [MAX_BYTES-1:0] stop;
  logic [         62:0] groups;
  logic [         62:0] aligned;
  logic [         63:0] ext_mask;

  // Find the first stop byte inside the message
  always_comb begin
    for (int k = 0; k < MAX_BYTES; k++) begin
      stop[k] = bytes[8*k+7] && in_msg[k];
    end
    count = '0;
    for (int k = MAX_BYTES - 1; k >= 0; k--) begin
      if (stop[k]) count = 4'(k + 1);
    end
    error = (count == '0);
  end

  // Pack the groups, most significant first, then right-align
  always_comb begin
    for (int k = 0; k < MAX_BYTES; k++) begin
      groups[7*(MAX_BYTES-1-k)+:7] = bytes[8*k+:7];
    end
    aligned = '0;
    for (int n = 1; n <= MAX_BYTES; n++) begin
      if (int'(count) == n) aligned = groups >> (7 * (MAX_BYTES - n));
    end
  end

  // Extend from bit 6 of the first byte when signed
  always_comb begin
    ext_mask = '1;
    for (int n = 1; n <= MAX_BYTES; n++) begin
      if (int'(count) == n) ext_mask = ~((64'd1 << (7 * n)) - 64'd1);
    end
    negative = sign && bytes[6] && !error;
    if (error) begin
      value = '0;
    end else if (negative) begin
      value = {1'b0, aligned} | ext_mask;
    end else begin
      value = {1'b0, aligned};
    end
  end

endmodule
