// Engine fetch synthesis wrapper

module pfh_fx_fetch_wrap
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
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic    [STEP_LIMIT_W-1:0] step_limit,
    input  logic                       start_ready,
    input  logic                       start_unknown,
    input  upc_t                       start_pc,
    input  logic                       start_bank,
    input  slot_t                      start_slot,
    input  logic    [    CONTEXTS-1:0] ctx_valid,
    input  seq_op_e                    seq_op,
    input  upc_t                       jump_target,
    input  logic                       fetch_stolen,
    input  logic                       taken,
    input  upc_t                       taken_target,
    output logic                       running,
    output logic                       e1_valid,
    output logic                       step_last,
    output upc_t                       e1_pc,
    output logic                       next_valid,
    output upc_t                       next_pc,
    output logic                       run_bank,
    output slot_t                      run_slot,
    output logic    [       CTX_W-1:0] run_ctx,
    output logic    [       CTX_W-1:0] free_ctx,
    output logic                       alloc_valid,
    output logic    [       CTX_W-1:0] alloc_ctx,
    output logic                       alloc_unknown
);

  pfh_fx_fetch #(
      .CONTEXTS(CONTEXTS)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_limit   (step_limit),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_bank   (start_bank),
      .start_slot   (start_slot),
      .ctx_valid    (ctx_valid),
      .seq_op       (seq_op),
      .jump_target  (jump_target),
      .fetch_stolen (fetch_stolen),
      .taken        (taken),
      .taken_target (taken_target),
      .running      (running),
      .e1_valid     (e1_valid),
      .step_last    (step_last),
      .e1_pc        (e1_pc),
      .next_valid   (next_valid),
      .next_pc      (next_pc),
      .run_bank     (run_bank),
      .run_slot     (run_slot),
      .run_ctx      (run_ctx),
      .free_ctx     (free_ctx),
      .alloc_valid  (alloc_valid),
      .alloc_ctx    (alloc_ctx),
      .alloc_unknown(alloc_unknown)
  );
endmodule
