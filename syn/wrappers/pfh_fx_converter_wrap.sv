// Engine converter synthesis wrapper

module pfh_fx_converter_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    // Match the engine's tag of context and body offset, and its window
    localparam int unsigned TAG_W  = 8,
    localparam int unsigned WINDOW = 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  conv_op_e                in_op,
    input  logic                    in_field_mode,
    input  logic     [         4:0] in_len,
    input  logic     [         4:0] in_scale,
    input  logic     [WINDOW*8-1:0] in_window,
    input  logic     [  WINDOW-1:0] in_in_msg,
    input  logic     [   TAG_W-1:0] in_tag,
    output logic     [         5:0] length,
    output logic                    early_valid,
    output logic     [   TAG_W-1:0] early_tag,
    output logic                    out_valid,
    output logic     [        63:0] out_value,
    output logic                    out_error,
    output logic     [   TAG_W-1:0] out_tag
);

  pfh_fx_converter #(
      .TAG_W (TAG_W),
      .WINDOW(WINDOW)
  ) u_converter (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_op        (in_op),
      .in_field_mode(in_field_mode),
      .in_len       (in_len),
      .in_scale     (in_scale),
      .in_window    (in_window),
      .in_in_msg    (in_in_msg),
      .in_tag       (in_tag),
      .length       (length),
      .early_valid  (early_valid),
      .early_tag    (early_tag),
      .out_valid    (out_valid),
      .out_value    (out_value),
      .out_error    (out_error),
      .out_tag      (out_tag)
  );
endmodule
