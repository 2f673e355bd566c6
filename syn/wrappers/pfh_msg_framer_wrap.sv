// Message framer synthesis wrapper

module pfh_msg_framer_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  feed_t                         feed,
    input  feed_cfg_t                     feed_cfg,
    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic        [    PATH_DW-1:0] in_data,
    input  logic        [  PATH_NB_W-1:0] in_nbytes,
    input  logic                          in_first,
    input  logic                          in_last,
    input  logic                          in_error,
    input  path_meta_t                    in_meta,
    output logic                          msg_valid,
    input  logic                          msg_ready,
    output msg_meta_t                     msg_meta,
    output logic        [     MSG_DW-1:0] msg_data,
    output logic                          ins_valid,
    input  logic                          ins_ready,
    output ins_meta_t                     ins_meta,
    output logic                          end_valid,
    input  logic                          end_ready,
    output end_report_t                   end_report,
    input  logic        [PROTO_SLOTS-1:0] active_bank,
    output logic                          pkt_busy,
    output slot_t                         pkt_slot,
    output logic                          pkt_bank,
    output logic                          issue_valid,
    output slot_t                         issue_slot,
    output logic                          issue_bank,
    output logic                          framer_busy,
    output ticket_t                       framer_ticket,
    input  ticket_t                       output_ticket
);

  pfh_path_if in ();
  pfh_msg_if msg ();
  pfh_ins_if ins ();
  pfh_end_if end_rep ();
  pfh_ucode_if #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) ucode ();
  pfh_bank_use_if bank_use ();
  pfh_flush_if flush ();

  // Connect packet path
  assign in.valid            = in_valid;
  assign in.data             = in_data;
  assign in.nbytes           = in_nbytes;
  assign in.first            = in_first;
  assign in.last             = in_last;
  assign in.error            = in_error;
  assign in.meta             = in_meta;
  assign in_ready            = in.ready;

  // Connect framed outputs
  assign msg_valid           = msg.valid;
  assign msg.ready           = msg_ready;
  assign msg_meta            = msg.meta;
  assign msg_data            = msg.data;
  assign ins_valid           = ins.valid;
  assign ins.ready           = ins_ready;
  assign ins_meta            = ins.meta;
  assign end_valid           = end_rep.valid;
  assign end_rep.ready       = end_ready;
  assign end_report          = end_rep.report;

  // Connect bank use
  assign ucode.active_bank   = active_bank;
  assign pkt_busy            = bank_use.pkt_busy;
  assign pkt_slot            = bank_use.pkt_slot;
  assign pkt_bank            = bank_use.pkt_bank;
  assign issue_valid         = bank_use.issue_valid;
  assign issue_slot          = bank_use.issue_slot;
  assign issue_bank          = bank_use.issue_bank;
  assign framer_busy         = flush.framer_busy;
  assign framer_ticket       = flush.framer_ticket;
  assign flush.output_ticket = output_ticket;

  pfh_msg_framer u_framer (
      .clk     (clk),
      .rst_n   (rst_n),
      .feed    (feed),
      .feed_cfg(feed_cfg),
      .in      (in),
      .msg     (msg),
      .ins     (ins),
      .end_rep (end_rep),
      .ucode   (ucode),
      .bank_use(bank_use),
      .flush   (flush)
  );
endmodule
