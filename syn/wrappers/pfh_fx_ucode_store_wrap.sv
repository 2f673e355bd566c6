// Microcode store synthesis wrapper

module pfh_fx_ucode_store_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    // Match the engine's own context count
    localparam int unsigned CONTEXTS = 4,
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        uc_valid,
    input  logic      [    UADDR_W-1:0] uc_addr,
    input  uword_t                      uc_data,
    input  logic                        jt_valid,
    input  logic      [    JADDR_W-1:0] jt_addr_in,
    input  jt_entry_t                   jt_data_in,
    input  logic      [PROTO_SLOTS-1:0] active_bank,
    output logic                        write_done,
    input  logic                        running,
    input  logic                        e1_valid,
    input  logic                        step_last,
    input  upc_t                        e1_pc,
    input  logic                        next_valid,
    input  upc_t                        next_pc,
    input  logic                        run_bank,
    input  slot_t                       run_slot,
    input  logic                        start_ready,
    input  logic                        start_unknown,
    input  upc_t                        start_pc,
    input  logic                        start_bank,
    input  slot_t                       start_slot,
    input  logic      [      CTX_W-1:0] free_ctx,
    input  logic      [   CONTEXTS-1:0] ctx_valid,
    input  logic                        room_now,
    input  logic                        room_at_start,
    output logic                        msg_ready,
    output uword_t                      fetch_data,
    output logic                        fetch_stolen,
    output logic                        jt_write,
    output logic      [    JADDR_W-1:0] jt_addr,
    output jt_entry_t                   jt_data
);

  pfh_ucode_if #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) ucode ();

  // Connect the microcode and jump table writes
  assign ucode.uc_valid    = uc_valid;
  assign ucode.uc_addr     = uc_addr;
  assign ucode.uc_data     = uc_data;
  assign ucode.jt_valid    = jt_valid;
  assign ucode.jt_addr     = jt_addr_in;
  assign ucode.jt_data     = jt_data_in;
  assign ucode.active_bank = active_bank;

  pfh_fx_ucode_store #(
      .CONTEXTS(CONTEXTS)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .ucode        (ucode),
      .write_done   (write_done),
      .running      (running),
      .e1_valid     (e1_valid),
      .step_last    (step_last),
      .e1_pc        (e1_pc),
      .next_valid   (next_valid),
      .next_pc      (next_pc),
      .run_bank     (run_bank),
      .run_slot     (run_slot),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_bank   (start_bank),
      .start_slot   (start_slot),
      .free_ctx     (free_ctx),
      .ctx_valid    (ctx_valid),
      .room_now     (room_now),
      .room_at_start(room_at_start),
      .msg_ready    (msg_ready),
      .fetch_data   (fetch_data),
      .fetch_stolen (fetch_stolen),
      .jt_write     (jt_write),
      .jt_addr      (jt_addr),
      .jt_data      (jt_data)
  );
endmodule
