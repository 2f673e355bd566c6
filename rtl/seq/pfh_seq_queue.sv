// Tracker command queue and disable flush

module pfh_seq_queue
  import pfh_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH  = 8,
    parameter  int unsigned DECIDE_LEVEL = 4,
    localparam int unsigned QUEUE_CNT_W  = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    pfh_cmd_if.tracker cmd,

    input logic push0,
    input logic push1,
    input cmd_t push0_cmd,
    input cmd_t push1_cmd,
    input logic extend_request,
    input blk_t extend_tail,
    input logic load_stage,
    input logic start_end,

    input logic [GAPS_PER_FEED-1:0] gap_valid,
    input logic [GAPS_PER_FEED-1:0] gap_newer,
    input logic [GAPS_PER_FEED-1:0] gap_next_valid,
    input logic [GAPS_PER_FEED-1:0] gap_prev_valid,
    input blk_t                     gap_next      [GAPS_PER_FEED],
    input blk_t                     gap_prev      [GAPS_PER_FEED],
    input logic [GAPS_PER_FEED-1:0] is_unpub,
    input logic                     list_valid,
    input blk_t                     list_tail,
    input logic                     parked_run,
    input blk_t                     parked_head,
    input blk_t                     parked_tail,
    input logic                     pending,
    input logic                     new_list_valid,
    input blk_t                     new_head,
    input blk_t                     new_tail,

    output logic [QUEUE_CNT_W-1:0] queue_count,
    output logic                   queue_room,
    output logic                   extend_ready,
    output blk_t                   last_tail,
    output logic                   flush_capture,
    output logic                   flush_active,
    output logic                   flush_done
);

  localparam int unsigned GAPS = GAPS_PER_FEED;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned FIELDS_W = COUNT_W + 2 * IDX_W + SEQ_W + TIME_W;
  localparam int unsigned NOTE_W = $bits(rec_kind_e) + $bits(cause_e);

  if ((FIELDS_W != SEQ_W + 128) || (NOTE_W > 2 * BLK_W)) begin : g_bad_layout
    $error("command fields do not overlay");
  end

  // Queue entry with the record fields of an insert laid over the packet fields. An insert
  // carries no packet range or blocks and the other kinds carry no record, so the fields of
  // the kind that is not pushed are zero and an OR packs them.
  typedef struct packed {
    cmd_kind_e           kind;
    src_t                src;
    flags_t              flags;
    blk_t                head;
    blk_t                tail;
    logic [FIELDS_W-1:0] body;
  } entry_t;

  // Pack a command into its entry
  function automatic entry_t pack(cmd_t c);
    entry_t e;
    e.kind = c.kind;
    e.src = c.src;
    e.flags = c.flags;
    {e.head, e.tail} = {c.head, c.tail} | (2 * BLK_W)'({c.ins.kind, c.ins.cause});
    e.body = {c.count, c.first_idx, c.last_idx, c.seq, c.ingress_time} |
        {c.ins.first, c.ins.count, c.ins.aux};
    return e;
  endfunction

  // Restore the command of an entry
  function automatic cmd_t unpack(entry_t e);
    cmd_t c;
    logic insert;
    insert = (e.kind == CMD_INSERT);
    c = '0;
    c.kind = e.kind;
    c.src = e.src;
    c.flags = e.flags;
    if (insert) begin
      {c.ins.kind, c.ins.cause} = NOTE_W'({e.head, e.tail});
      {c.ins.first, c.ins.count, c.ins.aux} = e.body;
    end else begin
      c.head = e.head;
      c.tail = e.tail;
      {c.count, c.first_idx, c.last_idx, c.seq, c.ingress_time} = e.body;
    end
    return c;
  endfunction

  // Command queue, up to two pushes a cycle
  entry_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr;
  logic [QUEUE_PTR_W-1:0] queue_rd;
  logic queue_pop;
  logic queue_push0;
  logic queue_push1;
  cmd_t queue_cmd0;
  cmd_t queue_cmd1;
  logic [QUEUE_PTR_W-1:0] queue_last;
  logic queue_extend;

  assign queue_room = (queue_count <= QUEUE_CNT_W'(DECIDE_LEVEL));
  assign queue_pop = cmd.valid && cmd.ready;
  assign cmd.valid = (queue_count != '0);
  assign cmd.cmd = unpack(queue[queue_rd]);
  assign queue_last = queue_wr - 1'b1;
  assign last_tail = queue[queue_last].tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
    end else begin
      queue_wr <= queue_wr + QUEUE_PTR_W'(queue_push0) + QUEUE_PTR_W'(queue_push1);
      queue_rd <= queue_rd + QUEUE_PTR_W'(queue_pop);
      queue_count <= queue_count + QUEUE_CNT_W'(queue_push0) + QUEUE_CNT_W'(queue_push1) -
          QUEUE_CNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push0) queue[queue_wr] <= pack(queue_cmd0);
    if (queue_push1) queue[queue_push0?queue_wr+1'b1 : queue_wr] <= pack(queue_cmd1);
    if (queue_extend) queue[queue_last].tail <= extend_tail;
  end

  // Append an in-order store, or a stored fill with the run behind it, to the newest queued drain
  // instead of queueing a drain of its own. Behind a long drain one command per packet fills the
  // queue and stops every decision of the feed until the drain ends, so its line FIFOs overflow.
  // An entry behind the head never leaves in this cycle, so its tail can still change. The drain
  // of a stored out-of-order fill is marked and stays alone. The readiness leaves from the queue
  // registers alone, and the tracker gates its link write with the late request itself.
  assign extend_ready = (queue_count >= QUEUE_CNT_W'(2)) &&
      (queue[queue_last].kind == CMD_DRAIN) && !queue[queue_last].flags[FLAG_OUT_OF_ORDER];
  assign queue_extend = extend_request && extend_ready;

  // Held runs handed to the drain reader on a disable, one run a cycle
  logic enable_q;
  logic flush_go;
  logic [GAPS-1:0] flush_mask;
  logic flush_lead;
  blk_t flush_lead_tail;
  logic flush_parked;
  blk_t flush_parked_head;
  blk_t flush_parked_tail;
  blk_t flush_list_tail;
  blk_t flush_new_head;
  blk_t flush_new_tail;
  logic [GAPS-1:0] run_behind;
  logic new_gap_valid;
  logic [3:0] new_gap_index;
  logic flush_pick_valid;
  logic [3:0] flush_pick;
  logic [3:0] flush_pick_next;
  logic flush_cmd_valid;
  blk_t flush_cmd_head;
  blk_t flush_cmd_tail;

  // Find the gaps with held data behind them and the first gap of a pending session
  always_comb begin
    new_gap_valid = 1'b0;
    new_gap_index = '0;
    for (int i = GAPS - 1; i >= 0; i--) begin
      run_behind[i] = (is_unpub[i] || gap_newer[i]) && gap_next_valid[i];
      if (gap_newer[i]) begin
        new_gap_valid = 1'b1;
        new_gap_index = 4'(i);
      end
    end
  end

  assign flush_capture = enable_q && !enable && !flush_active;

  // Pick the lowest run left to drain
  always_comb begin
    flush_pick_valid = 1'b0;
    flush_pick = '0;
    for (int i = GAPS - 1; i >= 0; i--) begin
      if (flush_mask[i]) begin
        flush_pick_valid = 1'b1;
        flush_pick = 4'(i);
      end
    end
    flush_pick_next = flush_pick + 1'b1;
    flush_cmd_valid = flush_lead || flush_parked || flush_pick_valid;
    flush_cmd_head  = flush_lead ? flush_new_head :
        (flush_parked ? flush_parked_head : gap_next[flush_pick]);
    if (flush_lead) begin
      flush_cmd_tail = flush_lead_tail;
    end else if (flush_parked) begin
      flush_cmd_tail = flush_parked_tail;
    end else if ((flush_pick != 4'(GAPS - 1)) && gap_valid[flush_pick_next] &&
                 (gap_newer[flush_pick_next] == gap_newer[flush_pick])) begin
      flush_cmd_tail = gap_prev[flush_pick_next];
    end else begin
      flush_cmd_tail = gap_newer[flush_pick] ? flush_new_tail : flush_list_tail;
    end
  end

  // Capture in the first disabled cycle, while the feed state is still intact. The gap table is
  // kept until the last run is queued, and no decision starts meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      flush_active <= 1'b0;
      flush_mask   <= '0;
      flush_lead   <= 1'b0;
      flush_parked <= 1'b0;
    end else begin
      enable_q <= enable;
      if (flush_capture) begin
        flush_mask <= run_behind & (list_valid ? '1 : gap_newer);
        flush_lead   <= pending && new_list_valid && (!new_gap_valid || gap_prev_valid[new_gap_index]);
        flush_parked <= parked_run;
        flush_active <= 1'b1;
      end else if (flush_active) begin
        if (!flush_cmd_valid) flush_active <= 1'b0;
        if (flush_go && flush_lead) flush_lead <= 1'b0;
        else if (flush_go && flush_parked) flush_parked <= 1'b0;
        else if (flush_go) flush_mask[flush_pick] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_capture) begin
      flush_lead_tail <= new_gap_valid ? gap_prev[new_gap_index] : new_tail;
      flush_list_tail <= list_tail;
      flush_new_head  <= new_head;
      flush_new_tail  <= new_tail;
      flush_parked_head <= parked_head;
      flush_parked_tail <= parked_tail;
    end
  end

  assign flush_go   = flush_active && flush_cmd_valid && load_stage && !start_end && queue_room;
  assign flush_done = flush_active && !flush_cmd_valid;

  // Merge the flush into the queue writes
  always_comb begin
    queue_push0 = push0 && !queue_extend;
    queue_push1 = push1;
    queue_cmd0  = push0_cmd;
    queue_cmd1  = push1_cmd;
    if (flush_go) begin
      queue_push0     = 1'b1;
      queue_cmd0      = '0;
      queue_cmd0.kind = CMD_DRAIN;
      queue_cmd0.head = flush_cmd_head;
      queue_cmd0.tail = flush_cmd_tail;
    end
  end

endmodule
