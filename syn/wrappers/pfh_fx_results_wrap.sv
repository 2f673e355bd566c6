// Engine result context synthesis wrapper

module pfh_fx_results_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    // Match the engine's own context count
    localparam int unsigned CONTEXTS = 4,
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         alloc_valid,
    input  logic        [     CTX_W-1:0] alloc_ctx,
    input  logic                         alloc_unknown,
    input  msg_meta_t                    alloc_meta,
    input  logic        [           7:0] alloc_type,
    output logic        [  CONTEXTS-1:0] ctx_valid,
    input  logic                         word_valid,
    input  logic        [     CTX_W-1:0] word_ctx,
    input  logic        [    BODY_W-1:0] word_bytes,
    input  logic        [BODY_BYTES-1:0] word_enable,
    input  logic                         word_field_error,
    input  logic                         word_action_valid,
    input  logic        [           7:0] word_action,
    input  logic                         word_last,
    input  logic                         word_step_error,
    input  logic                         word_conv,
    input  logic                         conv_early_valid,
    input  logic        [     CTX_W-1:0] conv_early_ctx,
    input  logic                         conv_valid,
    input  logic        [     CTX_W-1:0] conv_ctx,
    input  logic        [           5:0] conv_dest,
    input  logic        [          63:0] conv_value,
    input  logic                         conv_error,
    output logic                         res_valid,
    input  logic                         res_ready,
    output eng_result_t                  res_result,
    output logic                         done_valid,
    output slot_t                        done_slot,
    output logic                         done_bank
);

  pfh_res_if res ();

  // Connect the result output
  assign res_valid  = res.valid;
  assign res.ready  = res_ready;
  assign res_result = res.result;

  pfh_fx_results #(
      .CONTEXTS(CONTEXTS)
  ) u_results (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_ctx        (alloc_ctx),
      .alloc_unknown    (alloc_unknown),
      .alloc_meta       (alloc_meta),
      .alloc_type       (alloc_type),
      .ctx_valid        (ctx_valid),
      .word_valid       (word_valid),
      .word_ctx         (word_ctx),
      .word_bytes       (word_bytes),
      .word_enable      (word_enable),
      .word_field_error (word_field_error),
      .word_action_valid(word_action_valid),
      .word_action      (word_action),
      .word_last        (word_last),
      .word_step_error  (word_step_error),
      .word_conv        (word_conv),
      .conv_early_valid (conv_early_valid),
      .conv_early_ctx   (conv_early_ctx),
      .conv_valid       (conv_valid),
      .conv_ctx         (conv_ctx),
      .conv_dest        (conv_dest),
      .conv_value       (conv_value),
      .conv_error       (conv_error),
      .res              (res),
      .done_valid       (done_valid),
      .done_slot        (done_slot),
      .done_bank        (done_bank)
  );
endmodule
