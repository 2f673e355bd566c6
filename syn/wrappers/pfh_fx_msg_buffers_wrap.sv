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
    localparam int unsigned BUFFERS = 3,
    localparam int unsigned PTR_W   = $clog2(BUFFERS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  slot_cfg_t [  PROTO_SLOTS-1:0]      cfg_slot,
    input  logic                               msg_valid,
    output logic                               msg_ready,
    input  msg_meta_t                          msg_meta,
    input  logic      [       MSG_DW-1:0]      msg_data,
    input  logic                               exec_free,
    output logic                               lookup_en,
    output logic      [      JADDR_W-1:0]      lookup_addr,
    input  jt_entry_t                          lookup_data,
    input  logic                               lookup_stolen,
    output logic                               start_ready,
    output logic                               start_unknown,
    output upc_t                               start_pc,
    output msg_meta_t                          start_meta,
    output logic      [              7:0]      start_type,
    input  logic                               start_go,
    input  logic                               start_run,
    input  logic                               start_error,
    input  logic                               run_done,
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
  pfh_msg_if msg ();

  // Drive configuration, only the slot settings are read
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

  // Connect the message input
  assign msg.valid       = msg_valid;
  assign msg_ready       = msg.ready;
  assign msg.meta        = msg_meta;
  assign msg.data        = msg_data;

  pfh_fx_msg_buffers #(
      .BUFFERS(BUFFERS)
  ) u_buffers (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .msg          (msg),
      .exec_free    (exec_free),
      .lookup_en    (lookup_en),
      .lookup_addr  (lookup_addr),
      .lookup_data  (lookup_data),
      .lookup_stolen(lookup_stolen),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_meta   (start_meta),
      .start_type   (start_type),
      .start_go     (start_go),
      .start_run    (start_run),
      .start_error  (start_error),
      .run_done     (run_done),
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
