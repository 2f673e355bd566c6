// Engine message buffer synthesis wrapper

module pfh_fx_msg_buffers_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    // Match the engine's own buffer count
    localparam int unsigned BUFFERS  = 3,
    localparam int unsigned CONTEXTS = 4,
    localparam int unsigned PTR_W    = $clog2(BUFFERS),
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  slot_cfg_t [  PROTO_SLOTS-1:0]      cfg_slot,
    input  logic                               msg_valid,
    input  logic                               msg_ready,
    input  msg_meta_t                          msg_meta,
    input  logic      [       MSG_DW-1:0]      msg_data,
    input  logic                               jt_write,
    input  logic      [      JADDR_W-1:0]      jt_addr,
    input  jt_entry_t                          jt_data,
    input  logic                               running,
    input  logic                               e1_valid,
    input  logic                               step_last,
    input  seq_op_e                            seq_op,
    input  logic                               fetch_stolen,
    input  logic                               taken,
    input  logic      [        CTX_W-1:0]      free_ctx,
    input  logic      [     CONTEXTS-1:0]      ctx_valid,
    output logic                               start_ready,
    output logic                               start_unknown,
    output upc_t                               start_pc,
    output logic                               start_bank,
    output slot_t                              start_slot,
    output logic                               room_now,
    output logic                               room_at_start,
    output msg_meta_t                          alloc_meta,
    output logic      [              7:0]      alloc_type,
    output logic      [       MSG_DW-1:0]      run_data,
    output logic      [    MSG_LEN_W-1:0]      run_len,
    output logic      [MSG_MAX_BYTES-1:0]      run_stops,
    output logic      [MSG_MAX_BYTES-1:0][6:0] run_before,
    output logic      [    MSG_LEN_W-1:0]      run_total,
    output logic      [      BUFFERS-1:0]      buf_full,
    output logic      [        PTR_W-1:0]      load_ptr,
    output logic      [        PTR_W-1:0]      run_ptr
);

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();

  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign cfg.feed[feed] = '0;
  end
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg.slot[slot] = cfg_slot[slot];
  end
  assign cfg.cycle       = '0;
  assign cfg.step_limit  = '0;
  assign cfg.mt_wr_valid = 1'b0;
  assign cfg.mt_wr_index = '0;
  assign cfg.mt_wr_entry = '0;

  pfh_fx_msg_buffers #(
      .BUFFERS (BUFFERS),
      .CONTEXTS(CONTEXTS)
  ) u_buffers (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .msg_valid    (msg_valid),
      .msg_ready    (msg_ready),
      .msg_meta     (msg_meta),
      .msg_data     (msg_data),
      .jt_write     (jt_write),
      .jt_addr      (jt_addr),
      .jt_data      (jt_data),
      .running      (running),
      .e1_valid     (e1_valid),
      .step_last    (step_last),
      .seq_op       (seq_op),
      .fetch_stolen (fetch_stolen),
      .taken        (taken),
      .free_ctx     (free_ctx),
      .ctx_valid    (ctx_valid),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_bank   (start_bank),
      .start_slot   (start_slot),
      .room_now     (room_now),
      .room_at_start(room_at_start),
      .alloc_meta   (alloc_meta),
      .alloc_type   (alloc_type),
      .run_data     (run_data),
      .run_len      (run_len),
      .run_stops    (run_stops),
      .run_before   (run_before),
      .run_total    (run_total),
      .buf_full     (buf_full),
      .load_ptr     (load_ptr),
      .run_ptr      (run_ptr)
  );
endmodule
