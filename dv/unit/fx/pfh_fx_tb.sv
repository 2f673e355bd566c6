// Extraction engine unit testbench top

module pfh_fx_tb
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input slot_cfg_t [PROTO_SLOTS-1:0] slot_cfg,
    input logic [STEP_LIMIT_W-1:0] step_limit,

    // Microcode and jump table writes
    input  logic                   uc_valid,
    input  logic [    UADDR_W-1:0] uc_addr,
    input  logic [    UWORD_W-1:0] uc_data,
    input  logic                   jt_valid,
    input  logic [    JADDR_W-1:0] jt_addr,
    input  logic [       JT_W-1:0] jt_data,
    output logic                   wr_done,
    input  logic [PROTO_SLOTS-1:0] active_bank,
    output logic                   done_valid,
    output logic [     SLOT_W-1:0] done_slot,
    output logic                   done_bank,

    // Message input
    input  logic                   msg_valid,
    output logic                   msg_ready,
    input  logic   [   MSG_DW-1:0] msg_data,
    input  feed_t                  msg_feed,
    input  logic   [ TICKET_W-1:0] msg_ticket,
    input  src_t                   msg_source,
    input  logic   [   SLOT_W-1:0] msg_slot,
    input  logic                   msg_bank,
    input  logic   [    SEQ_W-1:0] msg_seq,
    input  logic   [    IDX_W-1:0] msg_index,
    input  logic   [   TIME_W-1:0] msg_time,
    input  flags_t                 msg_flags,
    input  logic   [MSG_LEN_W-1:0] msg_len,

    // Result output
    output logic                      res_valid,
    input  logic                      res_ready,
    output rec_kind_e                 res_kind,
    output logic      [         15:0] res_cause,
    output logic      [          7:0] res_msg_type,
    output logic      [          7:0] res_action,
    output logic                      res_field_error,
    output logic      [   BODY_W-1:0] res_body,
    output feed_t                     res_feed,
    output logic      [ TICKET_W-1:0] res_ticket,
    output src_t                      res_source,
    output logic      [   SLOT_W-1:0] res_slot,
    output logic                      res_bank,
    output logic      [    SEQ_W-1:0] res_seq,
    output logic      [    IDX_W-1:0] res_index,
    output logic      [   TIME_W-1:0] res_time,
    output flags_t                    res_flags,
    output logic      [MSG_LEN_W-1:0] res_len
);

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_ucode_if #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) ucode ();
  pfh_engine_done_if done ();
  pfh_msg_if msg ();
  pfh_res_if res ();

  // Drive the configuration the engine reads
  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) cfg.feed[f] = '0;
    for (int s = 0; s < PROTO_SLOTS; s++) cfg.slot[s] = slot_cfg[s];
    cfg.step_limit  = step_limit;
    cfg.mt_wr_valid = 1'b0;
    cfg.mt_wr_index = '0;
    cfg.mt_wr_entry = '0;
  end

  // Drive the CSR side of the microcode interface
  assign ucode.uc_valid = uc_valid;
  assign ucode.uc_addr = uc_addr;
  assign ucode.uc_data = uc_data;
  assign ucode.jt_valid = jt_valid;
  assign ucode.jt_addr = jt_addr;
  assign ucode.jt_data = jt_data;
  assign ucode.active_bank = active_bank;
  assign wr_done = done.wr_done;
  assign done_valid = done.done_valid;
  assign done_slot = done.done_slot;
  assign done_bank = done.done_bank;

  // Tie off the framer side
  always_comb begin
    ucode.pkt_busy    = '0;
    ucode.pkt_bank    = '0;
    ucode.issue_valid = '0;
    ucode.issue_bank  = '0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      ucode.pkt_slot[f]   = '0;
      ucode.issue_slot[f] = '0;
    end
  end

  // Pack the message
  assign msg.valid = msg_valid;
  assign msg_ready = msg.ready;
  assign msg.data = msg_data;
  assign msg.meta.feed = msg_feed;
  assign msg.meta.ticket = msg_ticket;
  assign msg.meta.source = msg_source;
  assign msg.meta.slot = msg_slot;
  assign msg.meta.bank = msg_bank;
  assign msg.meta.seq = msg_seq;
  assign msg.meta.index = msg_index;
  assign msg.meta.ingress_time = msg_time;
  assign msg.meta.flags = msg_flags;
  assign msg.meta.len = msg_len;

  // Unpack the result
  assign res_valid = res.valid;
  assign res.ready = res_ready;
  assign res_kind = res.result.kind;
  assign res_cause = res.result.cause;
  assign res_msg_type = res.result.msg_type;
  assign res_action = res.result.action;
  assign res_field_error = res.result.field_error;
  assign res_body = res.result.body;
  assign res_feed = res.result.meta.feed;
  assign res_ticket = res.result.meta.ticket;
  assign res_source = res.result.meta.source;
  assign res_slot = res.result.meta.slot;
  assign res_bank = res.result.meta.bank;
  assign res_seq = res.result.meta.seq;
  assign res_index = res.result.meta.index;
  assign res_time = res.result.meta.ingress_time;
  assign res_flags = res.result.meta.flags;
  assign res_len = res.result.meta.len;

  pfh_fx_engine u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .ucode(ucode.engine),
      .done (done.engine),
      .msg  (msg.dst),
      .res  (res.src)
  );

endmodule
