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
    localparam int unsigned CTX_W = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic    [STEP_LIMIT_W-1:0] step_limit,
    input  logic                       start_ready,
    input  logic                       start_unknown,
    input  upc_t                       start_pc,
    input  logic                       start_bank,
    input  slot_t                      start_slot,
    input  logic                       alloc_ready,
    input  logic    [       CTX_W-1:0] alloc_ctx,
    output logic                       start_go,
    output logic                       start_run,
    output logic                       start_error,
    output logic                       exec_free,
    output logic                       fetch_en,
    output logic    [     UADDR_W-1:0] fetch_addr,
    input  seq_op_e                    seq_op,
    input  upc_t                       jump_target,
    input  logic                       fetch_stolen,
    input  logic                       taken,
    input  upc_t                       taken_target,
    output logic                       running,
    output logic                       e1_live,
    output logic                       e1_last,
    output logic                       e1_step_error,
    output logic    [       CTX_W-1:0] run_ctx
);

  pfh_fx_fetch #(
      .CTX_W(CTX_W)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_limit   (step_limit),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_bank   (start_bank),
      .start_slot   (start_slot),
      .alloc_ready  (alloc_ready),
      .alloc_ctx    (alloc_ctx),
      .start_go     (start_go),
      .start_run    (start_run),
      .start_error  (start_error),
      .exec_free    (exec_free),
      .fetch_en     (fetch_en),
      .fetch_addr   (fetch_addr),
      .seq_op       (seq_op),
      .jump_target  (jump_target),
      .fetch_stolen (fetch_stolen),
      .taken        (taken),
      .taken_target (taken_target),
      .running      (running),
      .e1_live      (e1_live),
      .e1_last      (e1_last),
      .e1_step_error(e1_step_error),
      .run_ctx      (run_ctx)
  );
endmodule
