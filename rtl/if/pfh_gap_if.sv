// Tracker to gap controller

interface pfh_gap_if;
  import pfh_pkg::*;

  // Gap table view, entries in sequence order from index 0, the pending session's entries last
  logic     [GAPS_PER_FEED-1:0] valid;
  logic     [              1:0] state          [GAPS_PER_FEED];
  seq_t                         first          [GAPS_PER_FEED];
  seq_t                         stop           [GAPS_PER_FEED];
  logic     [GAPS_PER_FEED-1:0] prev_valid;
  blk_t                         prev           [GAPS_PER_FEED];
  logic     [GAPS_PER_FEED-1:0] next_valid;
  blk_t                         next           [GAPS_PER_FEED];
  logic     [GAPS_PER_FEED-1:0] hold_due;
  logic     [GAPS_PER_FEED-1:0] abandon_due;
  logic     [              4:0] count;
  logic     [GAPS_PER_FEED-1:0] newer;
  logic     [GAPS_PER_FEED-1:0] owed;

  // Session change deadline, one hold time from start
  logic                         boundary_due;

  // Table update in the decision commit cycle
  logic                         wr_valid;
  logic     [              3:0] wr_index;
  logic     [              1:0] wr_state;
  seq_t                         wr_first;
  seq_t                         wr_stop;
  logic                         wr_prev_valid;
  blk_t                         wr_prev;
  logic                         wr_next_valid;
  blk_t                         wr_next;
  logic                         wr_owed;
  logic                         nprev_valid;
  logic     [              3:0] nprev_index;
  blk_t                         nprev;
  logic                         pnext_valid;
  logic     [              3:0] pnext_index;
  blk_t                         pnext;
  logic                         ins_valid;
  logic     [              3:0] ins_index;
  logic                         ins_copy;
  logic     [              1:0] ins_state;
  seq_t                         ins_first;
  seq_t                         ins_stop;
  logic                         ins_prev_valid;
  blk_t                         ins_prev;
  logic                         ins_next_valid;
  blk_t                         ins_next;
  logic                         ins_newer;
  logic                         ins_owed;
  logic                         rm_valid;
  logic     [              3:0] rm_index;
  logic                         clear;
  logic                         boundary_start;
  logic                         promote;

  // Recovery request queue
  logic                         req_push;
  session_t                     req_session;
  seq_t                         req_first;
  logic     [             63:0] req_count;
  logic                         req_room;

  modport tracker(
      input valid,
      input state,
      input first,
      input stop,
      input prev_valid,
      input prev,
      input next_valid,
      input next,
      input hold_due,
      input abandon_due,
      input count,
      input newer,
      input owed,
      input boundary_due,
      output wr_valid,
      output wr_index,
      output wr_state,
      output wr_first,
      output wr_stop,
      output wr_prev_valid,
      output wr_prev,
      output wr_next_valid,
      output wr_next,
      output wr_owed,
      output nprev_valid,
      output nprev_index,
      output nprev,
      output pnext_valid,
      output pnext_index,
      output pnext,
      output ins_valid,
      output ins_index,
      output ins_copy,
      output ins_state,
      output ins_first,
      output ins_stop,
      output ins_prev_valid,
      output ins_prev,
      output ins_next_valid,
      output ins_next,
      output ins_newer,
      output ins_owed,
      output rm_valid,
      output rm_index,
      output clear,
      output boundary_start,
      output promote,
      output req_push,
      output req_session,
      output req_first,
      output req_count,
      input req_room
  );

  modport gap(
      output valid,
      output state,
      output first,
      output stop,
      output prev_valid,
      output prev,
      output next_valid,
      output next,
      output hold_due,
      output abandon_due,
      output count,
      output newer,
      output owed,
      output boundary_due,
      input wr_valid,
      input wr_index,
      input wr_state,
      input wr_first,
      input wr_stop,
      input wr_prev_valid,
      input wr_prev,
      input wr_next_valid,
      input wr_next,
      input wr_owed,
      input nprev_valid,
      input nprev_index,
      input nprev,
      input pnext_valid,
      input pnext_index,
      input pnext,
      input ins_valid,
      input ins_index,
      input ins_copy,
      input ins_state,
      input ins_first,
      input ins_stop,
      input ins_prev_valid,
      input ins_prev,
      input ins_next_valid,
      input ins_next,
      input ins_newer,
      input ins_owed,
      input rm_valid,
      input rm_index,
      input clear,
      input boundary_start,
      input promote,
      input req_push,
      input req_session,
      input req_first,
      input req_count,
      output req_room
  );
endinterface
