// Gap controller synthesis wrapper

module pfh_gap_ctrl_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  feed_cfg_t                          cfg_feed,
    input  cyc_t                               cfg_cycle,
    output logic      [GAPS_PER_FEED-1:0]      gap_valid,
    output logic      [GAPS_PER_FEED-1:0][1:0] gap_state,
    output seq_t      [GAPS_PER_FEED-1:0]      gap_first,
    output seq_t      [GAPS_PER_FEED-1:0]      gap_stop,
    output logic      [GAPS_PER_FEED-1:0]      gap_prev_valid,
    output blk_t      [GAPS_PER_FEED-1:0]      gap_prev,
    output logic      [GAPS_PER_FEED-1:0]      gap_next_valid,
    output blk_t      [GAPS_PER_FEED-1:0]      gap_next,
    output logic      [GAPS_PER_FEED-1:0]      gap_hold_due,
    output logic      [GAPS_PER_FEED-1:0]      gap_abandon_due,
    output logic      [              4:0]      gap_count,
    output logic      [GAPS_PER_FEED-1:0]      gap_newer,
    output logic      [GAPS_PER_FEED-1:0]      gap_owed,
    output logic                               gap_boundary_due,
    input  logic                               gap_wr_valid,
    input  logic      [              3:0]      gap_wr_index,
    input  logic      [              1:0]      gap_wr_state,
    input  seq_t                               gap_wr_first,
    input  seq_t                               gap_wr_stop,
    input  logic                               gap_wr_prev_valid,
    input  blk_t                               gap_wr_prev,
    input  logic                               gap_wr_next_valid,
    input  blk_t                               gap_wr_next,
    input  logic                               gap_nprev_valid,
    input  logic      [              3:0]      gap_nprev_index,
    input  blk_t                               gap_nprev,
    input  logic                               gap_pnext_valid,
    input  logic      [              3:0]      gap_pnext_index,
    input  blk_t                               gap_pnext,
    input  logic                               gap_ins_valid,
    input  logic      [              3:0]      gap_ins_index,
    input  logic                               gap_ins_copy,
    input  logic      [              1:0]      gap_ins_state,
    input  seq_t                               gap_ins_first,
    input  seq_t                               gap_ins_stop,
    input  logic                               gap_ins_prev_valid,
    input  blk_t                               gap_ins_prev,
    input  logic                               gap_ins_next_valid,
    input  blk_t                               gap_ins_next,
    input  logic                               gap_ins_newer,
    input  logic                               gap_ins_owed,
    input  logic                               gap_rm_valid,
    input  logic      [              3:0]      gap_rm_index,
    input  logic                               gap_clear,
    input  logic                               gap_boundary_start,
    input  logic                               gap_promote,
    input  logic                               gap_req_push,
    input  session_t                           gap_req_session,
    input  seq_t                               gap_req_first,
    input  logic      [             63:0]      gap_req_count,
    output logic                               gap_req_room,
    output logic                               req_valid,
    input  logic                               req_ready,
    output session_t                           req_session,
    output seq_t                               req_first,
    output logic      [             63:0]      req_count,
    output logic                               req_queued
);

  pfh_gap_if gap ();
  pfh_req_if req ();
  pfh_flush_if flush ();

  // Connect the gap table to the tracker side
  for (genvar index = 0; index < GAPS_PER_FEED; index++) begin : g_gap
    assign gap_state[index] = gap.state[index];
    assign gap_first[index] = gap.first[index];
    assign gap_stop[index]  = gap.stop[index];
    assign gap_prev[index]  = gap.prev[index];
    assign gap_next[index]  = gap.next[index];
  end
  assign gap_valid          = gap.valid;
  assign gap_prev_valid     = gap.prev_valid;
  assign gap_next_valid     = gap.next_valid;
  assign gap_hold_due       = gap.hold_due;
  assign gap_abandon_due    = gap.abandon_due;
  assign gap_count          = gap.count;
  assign gap_newer          = gap.newer;
  assign gap_owed           = gap.owed;
  assign gap_boundary_due   = gap.boundary_due;

  // Connect the table writes
  assign gap.wr_valid       = gap_wr_valid;
  assign gap.wr_index       = gap_wr_index;
  assign gap.wr_state       = gap_wr_state;
  assign gap.wr_first       = gap_wr_first;
  assign gap.wr_stop        = gap_wr_stop;
  assign gap.wr_prev_valid  = gap_wr_prev_valid;
  assign gap.wr_prev        = gap_wr_prev;
  assign gap.wr_next_valid  = gap_wr_next_valid;
  assign gap.wr_next        = gap_wr_next;
  assign gap.nprev_valid    = gap_nprev_valid;
  assign gap.nprev_index    = gap_nprev_index;
  assign gap.nprev          = gap_nprev;
  assign gap.pnext_valid    = gap_pnext_valid;
  assign gap.pnext_index    = gap_pnext_index;
  assign gap.pnext          = gap_pnext;
  assign gap.ins_valid      = gap_ins_valid;
  assign gap.ins_index      = gap_ins_index;
  assign gap.ins_copy       = gap_ins_copy;
  assign gap.ins_state      = gap_ins_state;
  assign gap.ins_first      = gap_ins_first;
  assign gap.ins_stop       = gap_ins_stop;
  assign gap.ins_prev_valid = gap_ins_prev_valid;
  assign gap.ins_prev       = gap_ins_prev;
  assign gap.ins_next_valid = gap_ins_next_valid;
  assign gap.ins_next       = gap_ins_next;
  assign gap.ins_newer      = gap_ins_newer;
  assign gap.ins_owed       = gap_ins_owed;
  assign gap.rm_valid       = gap_rm_valid;
  assign gap.rm_index       = gap_rm_index;
  assign gap.clear          = gap_clear;
  assign gap.boundary_start = gap_boundary_start;
  assign gap.promote        = gap_promote;
  assign gap.req_push       = gap_req_push;
  assign gap.req_session    = gap_req_session;
  assign gap.req_first      = gap_req_first;
  assign gap.req_count      = gap_req_count;
  assign gap_req_room       = gap.req_room;

  // Connect recovery requests
  assign req_valid          = req.valid;
  assign req.ready          = req_ready;
  assign req_session        = req.session;
  assign req_first          = req.first;
  assign req_count          = req.count;
  assign req_queued         = flush.request_valid;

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
