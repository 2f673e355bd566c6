// Field-extraction engine synthesis wrapper

module pfh_fx_engine_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  cyc_t                            cfg_cycle,
    input  feed_cfg_t    [   NUM_FEEDS-1:0] cfg_feed,
    input  slot_cfg_t    [ PROTO_SLOTS-1:0] cfg_slot,
    input  logic         [STEP_LIMIT_W-1:0] cfg_step_limit,
    input  logic                            cfg_mt_wr_valid,
    input  logic         [ MATCH_IDX_W-1:0] cfg_mt_wr_index,
    input  match_entry_t                    cfg_mt_wr_entry,
    input  logic                            uc_valid,
    input  logic         [     UADDR_W-1:0] uc_addr,
    input  uword_t                          uc_data,
    input  logic                            jt_valid,
    input  logic         [     JADDR_W-1:0] jt_addr,
    input  jt_entry_t                       jt_data,
    output logic                            wr_done,
    input  logic         [ PROTO_SLOTS-1:0] active_bank,
    output logic                            done_valid,
    output slot_t                           done_slot,
    output logic                            done_bank,
    input  logic                            msg_valid,
    output logic                            msg_ready,
    input  msg_meta_t                       msg_meta,
    input  logic         [      MSG_DW-1:0] msg_data,
    output logic                            res_valid,
    input  logic                            res_ready,
    output eng_result_t                     res_result
);

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_ucode_if #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) ucode ();
  pfh_engine_done_if done ();
  pfh_msg_if msg ();
  pfh_res_if res ();

  // Drive configuration
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign cfg.feed[feed] = cfg_feed[feed];
  end
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg.slot[slot] = cfg_slot[slot];
  end
  assign cfg.cycle         = cfg_cycle;
  assign cfg.step_limit    = cfg_step_limit;
  assign cfg.mt_wr_valid   = cfg_mt_wr_valid;
  assign cfg.mt_wr_index   = cfg_mt_wr_index;
  assign cfg.mt_wr_entry   = cfg_mt_wr_entry;

  // Drive microcode writes
  assign ucode.uc_valid    = uc_valid;
  assign ucode.uc_addr     = uc_addr;
  assign ucode.uc_data     = uc_data;
  assign ucode.jt_valid    = jt_valid;
  assign ucode.jt_addr     = jt_addr;
  assign ucode.jt_data     = jt_data;
  assign ucode.active_bank = active_bank;
  assign wr_done           = done.wr_done;
  assign done_valid        = done.done_valid;
  assign done_slot         = done.done_slot;
  assign done_bank         = done.done_bank;

  // Connect message and result
  assign msg.valid         = msg_valid;
  assign msg.meta          = msg_meta;
  assign msg.data          = msg_data;
  assign msg_ready         = msg.ready;
  assign res_valid         = res.valid;
  assign res.ready         = res_ready;
  assign res_result        = res.result;

  pfh_fx_engine u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucode(ucode),
      .done (done),
      .msg  (msg),
      .res  (res)
  );
endmodule
