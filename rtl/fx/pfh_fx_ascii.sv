// ASCII decimal front end of the converter

module pfh_fx_ascii
  import pfh_pkg::*;
#(
    parameter int unsigned CHARS = 32
) (
    input logic clk,

    // Source window, valid in the converter's first stage
    input logic [CHARS*8-1:0] window,
    input logic [  CHARS-1:0] in_msg,
    input logic               field_mode,
    input logic [        4:0] max_chars,

    // Converted length, same cycle
    output logic [5:0] length,

    // Magnitude at 1e-8, five cycles later
    output logic [63:0] magnitude,
    output logic        overflow,
    output logic        negative,
    output logic        error
);

  localparam int unsigned POS_W = $clog2(CHARS + 1);
  localparam int unsigned MAX_DIGITS = 18;
  localparam int unsigned FRACTION_DIGITS = 8;
  localparam int unsigned KEPT_DIGITS = 19;
  localparam int unsigned PAD_DIGITS = 19;
  localparam int unsigned SPREAD = CHARS + PAD_DIGITS;

  localparam logic [7:0] CHAR_SPACE = 8'h20;
  localparam logic [7:0] CHAR_PLUS = 8'h2B;
  localparam logic [7:0] CHAR_MINUS = 8'h2D;
  localparam logic [7:0] CHAR_POINT = 8'h2E;
  localparam logic [7:0] CHAR_ZERO = 8'h30;
  localparam logic [7:0] CHAR_NINE = 8'h39;

  localparam logic [63:0] POW10[KEPT_DIGITS] = '{
      64'd1,
      64'd10,
      64'd100,
      64'd1000,
      64'd10000,
      64'd100000,
      64'd1000000,
      64'd10000000,
      64'd100000000,
      64'd1000000000,
      64'd10000000000,
      64'd100000000000,
      64'd1000000000000,
      64'd10000000000000,
      64'd100000000000000,
      64'd1000000000000000,
      64'd10000000000000000,
      64'd100000000000000000,
      64'd1000000000000000000
  };

  // Character classes
  logic [      7:0] chr              [      CHARS];
  logic [CHARS-1:0] is_space;
  logic [CHARS-1:0] is_sign;
  logic [CHARS-1:0] is_minus;
  logic [CHARS-1:0] is_digit;
  logic [CHARS-1:0] is_point;
  logic [CHARS-1:0] allowed;
  logic [CHARS-1:0] stop;
  logic [CHARS-1:0] all_space_before;
  logic [CHARS-1:0] point_before;
  logic [CHARS-1:0] fits;
  logic [CHARS-1:0] in_number;
  logic [CHARS-1:0] stop_before;
  logic [CHARS-1:0] digit_mask;
  logic [POS_W-1:0] stop_pos;
  logic             stop_found;
  logic [POS_W-1:0] end_pos;
  logic [POS_W-1:0] point_pos;
  logic             has_point;
  logic [POS_W-1:0] digit_count;
  logic             parse_error;
  logic             parse_negative;
  logic [POS_W-1:0] limit;

  // First stage registers
  logic [      3:0] s1_digit         [      CHARS];
  logic [POS_W-1:0] s1_anchor;
  logic             s1_negative;
  logic             s1_error;

  // Second stage registers
  logic [      3:0] s2_digit         [KEPT_DIGITS];
  logic             s2_high;
  logic             s2_negative;
  logic             s2_error;

  // Third stage registers
  logic [     26:0] s3_low;
  logic [     26:0] s3_mid;
  logic [     63:0] s3_high;
  logic             s3_overflow;
  logic             s3_negative;
  logic             s3_error;

  // Fourth stage registers
  logic [     63:0] s4_sum;
  logic [     63:0] s4_carry;
  logic             s4_overflow;
  logic             s4_negative;
  logic             s4_error;

  // Classify characters
  always_comb begin
    for (int k = 0; k < CHARS; k++) begin
      stop[k] = window[8*k+7] && in_msg[k];
    end
    limit = (max_chars == '0) ? POS_W'(CHARS) : POS_W'(max_chars);
    for (int k = 0; k < CHARS; k++) begin
      chr[k] = window[8*k+:8];
      if (field_mode) begin
        chr[k][7]  = 1'b0;
        allowed[k] = stop_found && (POS_W'(k) <= stop_pos);
      end else begin
        allowed[k] = in_msg[k] && (POS_W'(k) < limit);
      end
      is_space[k] = (chr[k] == CHAR_SPACE);
      is_minus[k] = (chr[k] == CHAR_MINUS);
      is_sign[k]  = (chr[k] == CHAR_PLUS) || is_minus[k];
      is_digit[k] = (chr[k] >= CHAR_ZERO) && (chr[k] <= CHAR_NINE);
      is_point[k] = (chr[k] == CHAR_POINT);
    end
  end

  // Mark characters that fit the number form
  for (genvar k = 0; k < CHARS; k++) begin : g_prefix
    if (k == 0) begin : g_first
      assign all_space_before[k] = 1'b1;
      assign point_before[k] = 1'b0;
      assign stop_before[k] = 1'b0;
      assign in_number[k] = fits[k];
    end else begin : g_rest
      assign all_space_before[k] = all_space_before[k-1] && is_space[k-1];
      assign point_before[k] = point_before[k-1] || is_point[k-1];
      assign stop_before[k] = stop_before[k-1] || stop[k-1];
      assign in_number[k] = in_number[k-1] && fits[k];
    end
  end

  always_comb begin
    for (int k = 0; k < CHARS; k++) begin
      if (all_space_before[k]) begin
        fits[k] = allowed[k] && (is_space[k] || is_sign[k] || is_digit[k] || is_point[k]);
      end else begin
        fits[k] = allowed[k] && (is_digit[k] || (is_point[k] && !point_before[k]));
      end
    end
  end

  // Locate the end, the point and the digits
  logic [CHARS-1:0] first_stop;
  logic [CHARS-1:0] end_onehot;

  always_comb begin
    first_stop = stop & ~stop_before;
    stop_found = (stop != '0);
    stop_pos   = '0;
    for (int k = 0; k < CHARS; k++) begin
      if (first_stop[k]) stop_pos = stop_pos | POS_W'(k);
    end
  end

  always_comb begin
    for (int k = 0; k < CHARS; k++) begin
      end_onehot[k] = in_number[k] && ((k == CHARS - 1) || !in_number[(k+1)%CHARS]);
    end
    end_pos = '0;
    for (int k = 0; k < CHARS; k++) begin
      if (end_onehot[k]) end_pos = end_pos | POS_W'(k + 1);
    end
    has_point = ((in_number & is_point) != '0);
    point_pos = '0;
    for (int k = 0; k < CHARS; k++) begin
      if (in_number[k] && is_point[k]) point_pos = point_pos | POS_W'(k);
    end
    parse_negative = ((in_number & all_space_before & is_minus) != '0);
    digit_mask = in_number & is_digit;
    digit_count = POS_W'($countones(digit_mask));
    parse_error = (digit_count == '0) || (digit_count > POS_W'(MAX_DIGITS));
    if (field_mode) begin
      if (!stop_found || end_pos != stop_pos + 1'b1) parse_error = 1'b1;
      length = stop_found ? 6'(stop_pos + 1'b1) : '0;
    end else begin
      length = 6'(end_pos);
    end
  end

  // Register the digits and the anchor
  always_ff @(posedge clk) begin
    for (int k = 0; k < CHARS; k++) begin
      s1_digit[k] <= digit_mask[k] ? chr[k][3:0] : 4'd0;
    end
    s1_anchor   <= has_point ? point_pos : end_pos;
    s1_negative <= parse_negative;
    s1_error    <= parse_error;
  end

  // Align the units digit just below the anchor, dropping digits past 1e-8
  logic [SPREAD*4-1:0] spread;
  logic [SPREAD*4-1:0] shifted_bits;
  logic [         3:0] shifted      [SPREAD];

  always_comb begin
    spread = '0;
    for (int k = 0; k < CHARS; k++) begin
      spread[4*(PAD_DIGITS+k)+:4] = s1_digit[k];
    end
    shifted_bits = spread >> (4 * s1_anchor);
    for (int m = 0; m < SPREAD; m++) begin
      shifted[m] = shifted_bits[4*m+:4];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < KEPT_DIGITS; k++) begin
      if (k >= FRACTION_DIGITS) begin
        s2_digit[k] <= shifted[PAD_DIGITS+FRACTION_DIGITS-1-k];
      end else begin
        s2_digit[k] <= shifted[PAD_DIGITS+FRACTION_DIGITS-k];
      end
    end
    s2_high <= 1'b0;
    for (int m = 0; m < PAD_DIGITS + FRACTION_DIGITS - KEPT_DIGITS; m++) begin
      if (shifted[m] != 4'd0) s2_high <= 1'b1;
    end
    s2_negative <= s1_negative;
    s2_error    <= s1_error;
  end

  // Scale each kept digit by its power of ten within its group
  logic [KEPT_DIGITS-1:0][63:0] scaled;

  for (genvar k = 0; k < KEPT_DIGITS; k++) begin : g_scale
    localparam logic [63:0] UNIT = (k >= 8 && k < 16) ? POW10[k-8] : POW10[k];
    always_comb begin
      case (s2_digit[k])
        4'd1: scaled[k] = UNIT;
        4'd2: scaled[k] = UNIT * 2;
        4'd3: scaled[k] = UNIT * 3;
        4'd4: scaled[k] = UNIT * 4;
        4'd5: scaled[k] = UNIT * 5;
        4'd6: scaled[k] = UNIT * 6;
        4'd7: scaled[k] = UNIT * 7;
        4'd8: scaled[k] = UNIT * 8;
        4'd9: scaled[k] = UNIT * 9;
        default: scaled[k] = '0;
      endcase
    end
  end

  // Sum eight digits at a time
  logic [7:0][26:0] low_terms;
  logic [7:0][26:0] mid_terms;
  logic [2:0][63:0] high_terms;
  logic [26:0] low_sum;
  logic [26:0] low_carry;
  logic [26:0] mid_sum;
  logic [26:0] mid_carry;
  logic [63:0] high_sum;
  logic [63:0] high_carry;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      low_terms[k] = scaled[k][26:0];
      mid_terms[k] = scaled[8+k][26:0];
    end
    for (int k = 0; k < 3; k++) begin
      high_terms[k] = scaled[16+k];
    end
  end

  pfh_fx_csa #(
      .N(8),
      .W(27)
  ) u_low_csa (
      .terms(low_terms),
      .sum  (low_sum),
      .carry(low_carry)
  );

  pfh_fx_csa #(
      .N(8),
      .W(27)
  ) u_mid_csa (
      .terms(mid_terms),
      .sum  (mid_sum),
      .carry(mid_carry)
  );

  pfh_fx_csa #(
      .N(3),
      .W(64)
  ) u_high_csa (
      .terms(high_terms),
      .sum  (high_sum),
      .carry(high_carry)
  );

  always_ff @(posedge clk) begin
    s3_low      <= low_sum + low_carry;
    s3_mid      <= mid_sum + mid_carry;
    s3_high     <= high_sum + high_carry;
    s3_overflow <= s2_high;
    s3_negative <= s2_negative;
    s3_error    <= s2_error;
  end

  // Combine the middle eight digits times 1e8 with the rest
  localparam logic [63:0] HUNDRED_MILLION = POW10[8];
  localparam int unsigned MID_TERMS = 12;
  localparam int unsigned COMBINE_TERMS = MID_TERMS + 2;

  logic [COMBINE_TERMS-1:0][63:0] combine_terms;
  logic [63:0] combine_sum;
  logic [63:0] combine_carry;

  function automatic int unsigned set_bit(logic [63:0] value, int unsigned n);
    int unsigned seen;
    seen = 0;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) begin
        if (seen == n) return b;
        seen++;
      end
    end
    return 0;
  endfunction

  for (genvar t = 0; t < MID_TERMS; t++) begin : g_combine
    localparam int unsigned SHIFT = set_bit(HUNDRED_MILLION, t);
    assign combine_terms[t] = 64'(s3_mid) << SHIFT;
  end
  assign combine_terms[MID_TERMS]   = 64'(s3_low);
  assign combine_terms[MID_TERMS+1] = s3_high;

  pfh_fx_csa #(
      .N(COMBINE_TERMS),
      .W(64)
  ) u_combine_csa (
      .terms(combine_terms),
      .sum  (combine_sum),
      .carry(combine_carry)
  );

  always_ff @(posedge clk) begin
    s4_sum      <= combine_sum;
    s4_carry    <= combine_carry;
    s4_overflow <= s3_overflow;
    s4_negative <= s3_negative;
    s4_error    <= s3_error;
  end

  // Final add
  always_ff @(posedge clk) begin
    magnitude <= s4_sum + s4_carry;
    overflow  <= s4_overflow;
    negative  <= s4_negative;
    error     <= s4_error;
  end

endmodule
