// Field converter

module pfh_fx_converter
  import pfh_pkg::*;
#(
    parameter int unsigned TAG_W  = 8,
    parameter int unsigned WINDOW = 32
) (
    input logic clk,
    input logic rst_n,

    // Operation and its source window
    input logic                    in_valid,
    input conv_op_e                in_op,
    input logic                    in_field_mode,
    input logic     [         4:0] in_len,
    input logic     [         4:0] in_scale,
    input logic     [WINDOW*8-1:0] in_window,
    input logic     [  WINDOW-1:0] in_in_msg,
    input logic     [   TAG_W-1:0] in_tag,

    // Converted length of the operation at the input, a cycle later
    output logic [5:0] length,

    // Result at 1e-8, six cycles after the input, and its valid and tag a cycle ahead
    output logic             early_valid,
    output logic [TAG_W-1:0] early_tag,
    output logic             out_valid,
    output logic [     63:0] out_value,
    output logic             out_error,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned VARINT_BYTES = 9;
  localparam int unsigned BINARY_BYTES = 8;
  localparam logic [63:0] MOST_POSITIVE = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] MOST_NEGATIVE = 64'h8000_0000_0000_0000;

  // Varint and binary decode
  logic [63:0] varint_value;
  logic        varint_negative;
  logic [ 3:0] varint_count;
  logic        varint_error;
  logic [63:0] binary_value;
  logic        binary_negative;
  logic        binary_error;
  logic [ 5:0] ascii_length;

  pfh_fx_stopbit u_varint (
      .bytes   (in_window[8*VARINT_BYTES-1:0]),
      .in_msg  (in_in_msg[VARINT_BYTES-1:0]),
      .sign    (in_len[4]),
      .value   (varint_value),
      .negative(varint_negative),
      .count   (varint_count),
      .error   (varint_error)
  );

  pfh_fx_bytes u_binary (
      .bytes     (in_window[8*BINARY_BYTES-1:0]),
      .in_msg    (in_in_msg[BINARY_BYTES-1:0]),
      .width_m1  (in_len[2:0]),
      .big_endian(in_len[3]),
      .sign      (in_len[4]),
      .value     (binary_value),
      .negative  (binary_negative),
      .error     (binary_error)
  );

  // Register the converted length
  always_ff @(posedge clk) begin
    case (in_op)
      CONV_ASCII:  length <= ascii_length;
      CONV_VARINT: length <= 6'(varint_count);
      CONV_BINARY: length <= 6'(in_len[2:0]) + 6'd1;
      default:     length <= '0;
    endcase
  end

  // ASCII path
  logic [63:0] ascii_magnitude;
  logic        ascii_overflow;
  logic        ascii_negative;
  logic        ascii_error;

  pfh_fx_ascii #(
      .CHARS(WINDOW)
  ) u_ascii (
      .clk       (clk),
      .window    (in_window),
      .in_msg    (in_in_msg),
      .field_mode(in_field_mode),
      .max_chars (in_len),
      .length    (ascii_length),
      .magnitude (ascii_magnitude),
      .overflow  (ascii_overflow),
      .negative  (ascii_negative),
      .error     (ascii_error)
  );

  // Register the decoded binary or varint value
  logic [63:0] s1_value;
  logic        s1_negative;
  logic        s1_error;
  logic [ 4:0] s1_scale;

  always_ff @(posedge clk) begin
    if (in_op == CONV_VARINT) begin
      s1_value    <= varint_value;
      s1_negative <= varint_negative;
      s1_error    <= varint_error;
    end else begin
      s1_value    <= binary_value;
      s1_negative <= binary_negative;
      s1_error    <= binary_error;
    end
    s1_scale <= in_scale;
  end

  // Rescale path
  logic [127:0] product;
  logic         divide;
  logic [  4:0] divide_power;
  logic         product_negative;
  logic         product_error;

  pfh_fx_rescale u_rescale (
      .clk             (clk),
      .value           (s1_value),
      .negative        (s1_negative),
      .error           (s1_error),
      .scale           (s1_scale),
      .product         (product),
      .divide          (divide),
      .divide_power    (divide_power),
      .product_negative(product_negative),
      .product_error   (product_error)
  );

  // Carry valid, operation and tag alongside
  logic     [STAGES-1:0]            stage_valid;
  conv_op_e                         stage_op    [STAGES];
  logic     [STAGES-1:0][TAG_W-1:0] stage_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid && (in_op != CONV_NONE)};
    end
  end

  always_ff @(posedge clk) begin
    stage_op[0]  <= in_op;
    stage_tag[0] <= in_tag;
    for (int s = 1; s < STAGES; s++) begin
      stage_op[s]  <= stage_op[s-1];
      stage_tag[s] <= stage_tag[s-1];
    end
  end

  assign early_valid = stage_valid[STAGES-1];
  assign early_tag   = stage_tag[STAGES-1];

  // Pick the quotient for a scale above eight, with the shift that matches each reciprocal
  logic [ 4:0] quotient_shift;
  logic        quotient_valid;
  logic [63:0] quotient;

  always_comb begin
    quotient_valid = 1'b1;
    case (divide_power)
      5'd1:  quotient_shift = 5'd0;
      5'd2:  quotient_shift = 5'd1;
      5'd3:  quotient_shift = 5'd3;
      5'd4:  quotient_shift = 5'd4;
      5'd5:  quotient_shift = 5'd6;
      5'd6:  quotient_shift = 5'd6;
      5'd7:  quotient_shift = 5'd7;
      5'd8:  quotient_shift = 5'd9;
      5'd9:  quotient_shift = 5'd10;
      5'd10: quotient_shift = 5'd11;
      5'd11: quotient_shift = 5'd12;
      5'd12: quotient_shift = 5'd14;
      5'd13: quotient_shift = 5'd16;
      5'd14: quotient_shift = 5'd15;
      5'd15: quotient_shift = 5'd19;
      5'd16: quotient_shift = 5'd19;
      5'd17: quotient_shift = 5'd21;
      5'd18: quotient_shift = 5'd23;
      5'd19: quotient_shift = 5'd24;
      default: begin
        quotient_shift = '0;
        quotient_valid = 1'b0;
      end
    endcase
    quotient = quotient_valid ? 64'(product[127:65] >> quotient_shift) : '0;
  end

  // Saturate and apply the sign
  logic [63:0] magnitude;
  logic        too_large;
  logic        negative;
  logic        source_error;
  logic [63:0] result;
  logic        result_error;

  always_comb begin
    if (stage_op[STAGES-1] == CONV_ASCII) begin
      magnitude    = ascii_magnitude;
      too_large    = ascii_overflow;
      negative     = ascii_negative;
      source_error = ascii_error;
    end else begin
      magnitude    = divide ? quotient : product[63:0];
      too_large    = !divide && (product[127:64] != '0);
      negative     = product_negative;
      source_error = product_error;
    end
    if (negative) begin
      too_large = too_large || (magnitude[63] && (magnitude[62:0] != '0));
    end else begin
      too_large = too_large || magnitude[63];
    end
    result_error = source_error || too_large;
    if (source_error) begin
      result = '0;
    end else if (too_large) begin
      result = negative ? MOST_NEGATIVE : MOST_POSITIVE;
    end else if (negative) begin
      result = ~magnitude + 64'd1;
    end else begin
      result = magnitude;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    out_value <= result;
    out_error <= result_error;
    out_tag   <= stage_tag[STAGES-1];
  end

endmodule
