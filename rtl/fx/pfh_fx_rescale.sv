// Decimal rescale of a binary or varint source

module pfh_fx_rescale (
    input logic clk,

    // Decoded source, one cycle after the converter input
    input logic [63:0] value,
    input logic        negative,
    input logic        error,
    input logic [ 4:0] scale,

    // Product four cycles later
    output logic [127:0] product,
    output logic         divide,
    output logic [  4:0] divide_power,
    output logic         product_negative,
    output logic         product_error
);

  localparam int unsigned FRACTION_DIGITS = 8;
  localparam int unsigned MAX_DIVIDE = 19;
  localparam int unsigned LIMB_W = 16;
  localparam int unsigned LIMBS = 4;
  localparam int unsigned PARTIALS = LIMBS * LIMBS;

  localparam logic [26:0] UP_FACTOR[FRACTION_DIGITS+1] = '{
      27'd100000000,
      27'd10000000,
      27'd1000000,
      27'd100000,
      27'd10000,
      27'd1000,
      27'd100,
      27'd10,
      27'd1
  };

  // Entry k-1 is M = ceil(2^s / 5^k) for the shift s used by the converter. With the
  // dividend first shifted right by k, (M * 5^k - 2^s) * 2^(64-k) < 2^s holds for every
  // entry, which makes the quotient exact for every 64-bit input.
  localparam logic [63:0] RECIPROCAL[MAX_DIVIDE] = '{
      64'd7378697629483820647,
      64'd2951479051793528259,
      64'd2361183241434822607,
      64'd944473296573929043,
      64'd755578637259143235,
      64'd151115727451828647,
      64'd60446290980731459,
      64'd48357032784585167,
      64'd19342813113834067,
      64'd7737125245533627,
      64'd3094850098213451,
      64'd2475880078570761,
      64'd1980704062856609,
      64'd198070406285661,
      64'd633825300114115,
      64'd126765060022823,
      64'd101412048018259,
      64'd81129638414607,
      64'd32451855365843
  };

  logic [        63:0]               magnitude;
  logic [         4:0]               power;
  logic [        63:0]               operand_a;
  logic [        63:0]               operand_b;
  logic                              scale_down;

  // Second stage registers
  logic [        63:0]               s2_a;
  logic [        63:0]               s2_b;
  logic                              s2_divide;
  logic [         4:0]               s2_power;
  logic                              s2_negative;
  logic                              s2_error;

  // Third stage registers
  logic [PARTIALS-1:0][2*LIMB_W-1:0] s3_partial;
  logic                              s3_divide;
  logic [         4:0]               s3_power;
  logic                              s3_negative;
  logic                              s3_error;

  // Fourth stage registers
  logic [       127:0]               s4_sum;
  logic [       127:0]               s4_carry;
  logic                              s4_divide;
  logic [         4:0]               s4_power;
  logic                              s4_negative;
  logic                              s4_error;

  // Pick the operands
  always_comb begin
    magnitude = negative ? (~value + 64'd1) : value;
    scale_down = (scale > 5'(FRACTION_DIGITS));
    power = scale - 5'(FRACTION_DIGITS);
    operand_a = '0;
    operand_b = '0;
    if (!scale_down) begin
      operand_a = magnitude;
      operand_b = 64'(UP_FACTOR[scale[3:0]]);
    end else if (power <= 5'(MAX_DIVIDE)) begin
      operand_a = magnitude >> power;
      operand_b = RECIPROCAL[power-5'd1];
    end
  end

  always_ff @(posedge clk) begin
    s2_a        <= operand_a;
    s2_b        <= operand_b;
    s2_divide   <= scale_down;
    s2_power    <= power;
    s2_negative <= negative;
    s2_error    <= error;
  end

  // Form the sixteen partial products
  always_ff @(posedge clk) begin
    for (int i = 0; i < LIMBS; i++) begin
      for (int j = 0; j < LIMBS; j++) begin
        s3_partial[LIMBS*i+j] <= s2_a[LIMB_W*i+:LIMB_W] * s2_b[LIMB_W*j+:LIMB_W];
      end
    end
    s3_divide   <= s2_divide;
    s3_power    <= s2_power;
    s3_negative <= s2_negative;
    s3_error    <= s2_error;
  end

  // Reduce them to a sum and a carry
  logic [PARTIALS-1:0][127:0] aligned;
  logic [127:0] reduced_sum;
  logic [127:0] reduced_carry;

  always_comb begin
    for (int i = 0; i < LIMBS; i++) begin
      for (int j = 0; j < LIMBS; j++) begin
        aligned[LIMBS*i+j] = 128'(s3_partial[LIMBS*i+j]) << (LIMB_W * (i + j));
      end
    end
  end

  pfh_fx_csa #(
      .N(PARTIALS),
      .W(128)
  ) u_csa (
      .terms(aligned),
      .sum  (reduced_sum),
      .carry(reduced_carry)
  );

  always_ff @(posedge clk) begin
    s4_sum      <= reduced_sum;
    s4_carry    <= reduced_carry;
    s4_divide   <= s3_divide;
    s4_power    <= s3_power;
    s4_negative <= s3_negative;
    s4_error    <= s3_error;
  end

  // Final add
  always_ff @(posedge clk) begin
    product          <= s4_sum + s4_carry;
    divide           <= s4_divide;
    divide_power     <= s4_power;
    product_negative <= s4_negative;
    product_error    <= s4_error;
  end

endmodule
