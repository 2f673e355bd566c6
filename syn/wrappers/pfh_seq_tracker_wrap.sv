// Sequence tracker and gap controller synthesis wrapper

module pfh_seq_tracker_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,

    localparam int unsigned NUM_SRC      = NUM_LINES + 1,
    localparam int unsigned STORE_BLOCKS = STORE_KIB * 1024 / BLOCK_BYTES
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  feed_t                     feed_index,
    input  cyc_t                      cfg_cycle,
    input  feed_cfg_t                 cfg_feed,
    input  logic        [NUM_SRC-1:0] desc_head_valid,
    input  pkt_desc_t   [NUM_SRC-1:0] desc_head,
    input  logic        [NUM_SRC-1:0] desc_tail_done,
    input  logic        [NUM_SRC-1:0] desc_frame_error,
    input  logic        [NUM_SRC-1:0] desc_next_valid,
    input  feed_t       [NUM_SRC-1:0] desc_next_feed,
    input  cyc_t        [NUM_SRC-1:0] desc_next_stamp,
    output logic                      desc_pop_valid,
    output src_t                      desc_pop_src,
    output logic                      verdict_valid,
    output src_t                      verdict_src,
    output verdict_t                  verdict_data,
    input  logic        [NUM_SRC-1:0] verdict_room,
    output logic                      cmd_valid,
    input  logic                      cmd_ready,
    output cmd_t                      cmd_data,
    input  logic                      store_handle_valid,
    input  blk_t                      store_handle,
    output logic                      store_handle_take,
    output logic                      store_link_valid,
    output blk_t                      store_link_from,
    output blk_t                      store_link_to,
    input  logic                      store_handback_valid,
    input  blk_t                      store_handback_handle,
    input  logic        [QUOTA_W-1:0] store_handback_blocks,
    input  logic                      end_valid,
    output logic                      end_ready,
    input  end_report_t               end_report,
    output logic                      status_feed_direct,
    output seq_t                      status_next_seq,
    output session_t                  status_session,
    output logic        [        4:0] status_open_gaps,
    output logic        [QUOTA_W-1:0] status_held_blocks,
    output logic                      status_busy,
    output cnt_evt_t                  cnt_feed_tracker,
    output cnt_evt_t                  cnt_src_tracker,
    output src_t                      cnt_tracker_src,
    output logic                      req_valid,
    input  logic                      req_ready,
    output session_t                  req_session,
    output seq_t                      req_first,
    output logic        [       63:0] req_count,
    output logic                      req_queued
);

  pfh_desc_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) desc ();
  pfh_pop_if desc_pop ();
  pfh_verdict_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) verdict ();
  pfh_feed_verdict_if feed_verdict ();
  pfh_cmd_if commands ();
  pfh_store_ctl_if store_ctl ();
  pfh_end_if end_rep ();
  pfh_gap_if gap ();
  pfh_tracker_status_if status ();
  pfh_tracker_cnt_if cnt ();
  pfh_req_if req ();
  pfh_flush_if flush ();

  // Connect decoder heads
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_src
    assign desc.head[src]       = desc_head[src];
    assign desc.next_feed[src]  = desc_next_feed[src];
    assign desc.next_stamp[src] = desc_next_stamp[src];
  end
  assign desc.head_valid           = desc_head_valid;
  assign desc.tail_done            = desc_tail_done;
  assign desc.frame_error          = desc_frame_error;
  assign desc.next_valid           = desc_next_valid;
  assign desc_pop_valid            = desc_pop.valid;
  assign desc_pop_src              = desc_pop.src;

  // Connect verdicts and commands
  assign verdict_valid             = feed_verdict.valid;
  assign verdict_src               = feed_verdict.src;
  assign verdict_data              = feed_verdict.verdict;
  assign verdict.room              = verdict_room;
  assign cmd_valid                 = commands.valid;
  assign commands.ready            = cmd_ready;
  assign cmd_data                  = commands.cmd;

  // Connect store control
  assign store_ctl.handle_valid    = store_handle_valid;
  assign store_ctl.handle          = store_handle;
  assign store_handle_take         = store_ctl.handle_take;
  assign store_link_valid          = store_ctl.link_valid;
  assign store_link_from           = store_ctl.link_from;
  assign store_link_to             = store_ctl.link_to;
  assign store_ctl.handback_valid  = store_handback_valid;
  assign store_ctl.handback_handle = store_handback_handle;
  assign store_ctl.handback_blocks = store_handback_blocks;

  // Connect end reports
  assign end_rep.valid             = end_valid;
  assign end_rep.report            = end_report;
  assign end_ready                 = end_rep.ready;

  // Connect status and counters
  assign status_feed_direct        = status.direct;
  assign status_next_seq           = status.next_seq;
  assign status_session            = status.session;
  assign status_open_gaps          = status.open_gaps;
  assign status_held_blocks        = status.held_blocks;
  assign status_busy               = status.busy;
  assign cnt_feed_tracker          = cnt.feed_events;
  assign cnt_src_tracker           = cnt.src_events;
  assign cnt_tracker_src           = cnt.src;

  // Connect recovery requests
  assign req_valid                 = req.valid;
  assign req.ready                 = req_ready;
  assign req_session               = req.session;
  assign req_first                 = req.first;
  assign req_count                 = req.count;
  assign req_queued                = flush.request_valid;

  pfh_seq_tracker #(
      .NUM_SRC     (NUM_SRC),
      .STORE_BLOCKS(STORE_BLOCKS)
  ) u_tracker (
      .clk         (clk),
      .rst_n       (rst_n),
      .feed_index  (feed_index),
      .fcfg        (cfg_feed),
      .cycle       (cfg_cycle),
      .desc        (desc),
      .desc_pop    (desc_pop),
      .verdict     (verdict),
      .feed_verdict(feed_verdict),
      .cmd         (commands),
      .store       (store_ctl),
      .end_rep     (end_rep),
      .gap         (gap),
      .status      (status),
      .cnt         (cnt)
  );

  pfh_gap_ctrl u_gap_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .fcfg (cfg_feed),
      .cycle(cfg_cycle),
      .gap  (gap),
      .req  (req),
      .flush(flush)
  );
endmodule
