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
  localparam int unsigned DIGITS = 33;
  localparam int unsigned ROWS = DIGITS + 1;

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

  logic [ 63:0] magnitude;
  logic [  4:0] power;
  logic [ 63:0] operand_a;
  logic [ 63:0] operand_b;
  logic         scale_down;

  // Second stage registers
  logic [ 63:0] s2_a;
  logic [ 63:0] s2_b;
  logic         s2_divide;
  logic [  4:0] s2_power;
  logic         s2_negative;
  logic         s2_error;

  // Third stage registers
  logic [127:0] s3_sum;
  logic [127:0] s3_carry;
  logic         s3_divide;
  logic [  4:0] s3_power;
  logic         s3_negative;
  logic         s3_error;

  // Fourth stage registers
  logic [127:0] s4_product;
  logic         s4_divide;
  logic [  4:0] s4_power;
  logic         s4_negative;
  logic         s4_error;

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

  // Remove the sign extension of every Booth row with one constant. A row holds
  // d * a as x + s - s * 2^65, with x the 65-bit multiple inverted when negative, and
  // each -s * 2^65 becomes the inverted sign bit above x plus a fixed -2^65.
  function automatic logic [127:0] sign_fix();
    logic [127:0] total;
    total = '0;
    for (int i = 0; i < DIGITS; i++) begin
      if (65 + 2 * i < 128) total = total + (128'd1 << (65 + 2 * i));
    end
    return ~total + 128'd1;
  endfunction

  localparam logic [127:0] SIGN_FIX = sign_fix();

  // Form radix-4 Booth rows of the product
  logic [DIGITS*2:0]        b_bits;
  logic [  ROWS-1:0][127:0] rows;
  logic [     127:0]        negate_ones;
  logic                     digit_one;
  logic                     digit_two;
  logic                     digit_neg;
  logic [      64:0]        multiple;

  always_comb begin
    b_bits = (DIGITS * 2 + 1)'({s2_b, 1'b0});
    negate_ones = '0;
    for (int i = 0; i < DIGITS; i++) begin
      digit_one = b_bits[2*i+1] ^ b_bits[2*i];
      digit_two = (b_bits[2*i+2] && !b_bits[2*i+1] && !b_bits[2*i]) ||
                  (!b_bits[2*i+2] && b_bits[2*i+1] && b_bits[2*i]);
      digit_neg = b_bits[2*i+2];
      if (digit_one) begin
        multiple = {1'b0, s2_a};
      end else if (digit_two) begin
        multiple = {s2_a, 1'b0};
      end else begin
        multiple = '0;
      end
      rows[i] = 128'({!digit_neg, multiple ^ {65{digit_neg}}}) << (2 * i);
      negate_ones = negate_ones | (128'(digit_neg) << (2 * i));
    end
    rows[DIGITS] = SIGN_FIX | negate_ones;
  end

  // Reduce the rows to a sum and a carry. The tree is built here rather than in a
  // submodule, so the constant zeros around each Booth row prune away.
  localparam int unsigned LAYERS = 8;

  function automatic int unsigned rows_left(int unsigned layers);
    int unsigned count;
    count = ROWS;
    for (int unsigned l = 0; l < layers; l++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  if (rows_left(LAYERS) != 2) begin : g_layers_check
    $error("LAYERS must reduce the Booth rows to two");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Rows past the count of a layer are tied to zero and never read
  logic [LAYERS:0][ROWS-1:0][127:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [127:0] reduced_sum;
  logic [127:0] reduced_carry;

  assign tree[0] = rows;

  for (genvar l = 0; l < LAYERS; l++) begin : g_layer
    localparam int unsigned COUNT = rows_left(l);
    localparam int unsigned GROUPS = COUNT / 3;
    localparam int unsigned NEXT = 2 * GROUPS + COUNT % 3;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      if (r < 2 * GROUPS && r % 2 == 0) begin : g_sum
        assign tree[l+1][r] = tree[l][3*(r/2)] ^ tree[l][3*(r/2)+1] ^ tree[l][3*(r/2)+2];
      end else if (r < 2 * GROUPS) begin : g_carry
        assign tree[l+1][r] = ((tree[l][3*(r/2)] & tree[l][3*(r/2)+1]) |
                               (tree[l][3*(r/2)] & tree[l][3*(r/2)+2]) |
                               (tree[l][3*(r/2)+1] & tree[l][3*(r/2)+2])) << 1;
      end else if (r < NEXT) begin : g_pass
        assign tree[l+1][r] = tree[l][r+GROUPS];
      end else begin : g_zero
        assign tree[l+1][r] = '0;
      end
    end
  end

  assign reduced_sum   = tree[LAYERS][0];
  assign reduced_carry = tree[LAYERS][1];

  always_ff @(posedge clk) begin
    s3_sum      <= reduced_sum;
    s3_carry    <= reduced_carry;
    s3_divide   <= s2_divide;
    s3_power    <= s2_power;
    s3_negative <= s2_negative;
    s3_error    <= s2_error;
  end

  // Add the sum and the carry
  always_ff @(posedge clk) begin
    s4_product  <= s3_sum + s3_carry;
    s4_divide   <= s3_divide;
    s4_power    <= s3_power;
    s4_negative <= s3_negative;
    s4_error    <= s3_error;
  end

  // Hold the product for the quotient select
  always_ff @(posedge clk) begin
    product          <= s4_product;
    divide           <= s4_divide;
    divide_power     <= s4_power;
    product_negative <= s4_negative;
    product_error    <= s4_error;
  end

endmodule
