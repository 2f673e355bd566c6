// Line arbiter and sequence tracker

module pfh_seq_tracker
  import pfh_pkg::*;
  import pfh_seq_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 9,
    parameter int unsigned STORE_BLOCKS = 4096
) (
    input logic                         clk,
    input logic                         rst_n,
    input feed_t                        feed_index,
    // Only some configuration fields matter to the tracker
    /* verilator lint_off UNUSEDSIGNAL */
    input feed_cfg_t                    fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cyc_t                         cycle,
          pfh_desc_if.tracker           desc,
          pfh_pop_if.tracker            desc_pop,
          pfh_verdict_if.tracker        verdict,
          pfh_feed_verdict_if.tracker   feed_verdict,
          pfh_cmd_if.tracker            cmd,
          pfh_store_ctl_if.tracker      store,
          pfh_end_if.tracker            end_rep,
          pfh_gap_if.tracker            gap,
          pfh_tracker_status_if.tracker status,
          pfh_tracker_cnt_if.tracker    cnt
);

  localparam int unsigned GAPS = GAPS_PER_FEED;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  // Two entries for a decision's pushes and two kept for end reports
  localparam int unsigned DECIDE_LEVEL = QUEUE_DEPTH - 4;
  // A pop reaches the decoder one cycle after the commit and its next head is shown one cycle
  // later, so the age matrix holds the popped head for two cycles
  localparam int unsigned RECENT_CYCLES = 2;
  // A line head reaches the tracker several cycles after the cycle it is stamped with, while the
  // recovery decoder shows its head in the cycle it stamps it. Hold a recovered head back for
  // RCV_LAG cycles, so that a line header that completed first is seen and goes first. The
  // checker asserts that no line head is shown later than that.
  localparam int unsigned RCV_LAG = 12;
  localparam int unsigned SRC_POS_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam int unsigned ABANDONED_RANGES = 8;

  typedef enum logic [1:0] {
    STAGE_LOAD    = 2'd0,
    STAGE_COMPARE = 2'd1,
    STAGE_COMMIT  = 2'd2
  } stage_e;

  typedef enum logic [1:0] {
    JOB_PACKET = 2'd0,
    JOB_END    = 2'd1,
    JOB_EVENT  = 2'd2
  } job_e;

  // Quota clipped to the store
  logic [QUOTA_W-1:0] quota;
  assign quota = (32'(fcfg.quota_blocks) > STORE_BLOCKS) ? QUOTA_W'(STORE_BLOCKS) :
      fcfg.quota_blocks;

  // Feed state
  seq_t next_seq;
  seq_t top_seq;
  seq_t flight_lo;
  seq_t cut_top;
  seq_t drain_top;
  seq_t fill_first;
  logic [4:0] stored_out_of_order;
  session_t session;
  logic session_valid;
  session_t prev_session;
  logic prev_session_valid;
  logic pending;
  session_t new_session;
  logic new_valid;
  seq_t new_next;
  seq_t new_first;
  logic new_list_valid;
  blk_t new_head;
  blk_t new_tail;
  logic list_valid;
  blk_t list_tail;
  logic [QUOTA_W-1:0] held_blocks;
  logic fencing;
  logic give_back;
  logic [4:0] quota_count;
  logic table_full_pending;
  logic session_ending;
  logic lost_valid;
  logic parked_valid;
  seq_t parked_first;
  seq_t parked_stop;
  logic parked_next_valid;
  blk_t parked_next;
  seq_t abandoned_first;
  seq_t abandoned_stop;

  // Per-source state
  logic [NUM_SRC-1:0] cont_valid;
  idx_t cont_idx[NUM_SRC];
  logic [NUM_SRC-1:0] eligible;
  logic [NUM_SRC-1:0] older[NUM_SRC];
  logic [NUM_SRC-1:0] earlier[NUM_SRC];
  logic sel_overtaken;

  // Decision pipeline
  stage_e stage;
  job_e job;

  logic sel_valid;
  src_t sel_src;
  logic [SRC_POS_W-1:0] sel_pos;
  pkt_desc_t sel_desc;
  logic [31:0] sel_delta;
  seq_t sel_ref;

  // Extend a session's first sequence against FIRST_SEQ, later ones against P.
  // A reference of 2^31 zero-extends every 32-bit value, as FIRST_SEEN needs.
  seq_t extend_ref;
  assign extend_ref = session_valid ? next_seq :
      (fcfg.first_seen ? seq_t'(64'h8000_0000) : fcfg.first_seq);

  pfh_seq_arb #(
      .NUM_SRC(NUM_SRC)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .head        (desc.head),
      .eligible    (eligible),
      .next_seq    (extend_ref),
      .new_valid   (pending && new_valid),
      .new_session (new_session),
      .new_next_seq(new_next),
      .older       (older),
      .earlier     (earlier),
      .sel_valid   (sel_valid),
      .sel_src     (sel_src),
      .sel_desc    (sel_desc),
      .sel_delta   (sel_delta),
      .sel_ref     (sel_ref)
  );

  // Source index sized to the source arrays
  assign sel_pos = SRC_POS_W'(sel_src);

  // Gap table summary over the current session's entries, which come before the pending ones
  logic [GAPS-1:0] is_current;
  logic [GAPS-1:0] is_unpub;
  logic [4:0] old_count;
  logic [4:0] open_count;
  logic head_valid;
  logic [3:0] head_index;
  logic head2_valid;
  logic [3:0] head2_index;
  logic table_full;
  logic [3:0] last_index;
  logic last_open;

  always_comb begin
    head_valid = 1'b0;
    head_index = '0;
    old_count  = '0;
    open_count = '0;
    for (int i = GAPS - 1; i >= 0; i--) begin
      is_current[i] = gap.valid[i] && !gap.newer[i];
      is_unpub[i]   = is_current[i] && (gap.state[i] != GAP_PUBLISHED);
      old_count     = old_count + 5'(is_current[i]);
      open_count    = open_count + 5'(is_unpub[i] && (gap.state[i] != GAP_FILLING));
      if (is_unpub[i]) begin
        head_valid = 1'b1;
        head_index = 4'(i);
      end
    end
    last_index  = old_count[3:0] - 1'b1;
    last_open   = head_valid && !gap.next_valid[last_index];
    head2_index = head_index + 1'b1;
    head2_valid = head_valid && (head_index != 4'(GAPS - 1)) && is_current[head2_index];
    table_full  = (gap.count == 5'(GAPS));
  end

  // Table summary for the commit stage
  // Only the commit stage writes the gap table, so the summary taken in the compare cycle still
  // holds in the commit cycle, and the commit reads no encode of the table. A clear at the end of
  // the compare cycle leaves the summary of the empty table.
  typedef struct packed {
    logic [GAPS-1:0] is_current;
    logic [4:0]      old_count;
    logic [4:0]      open_count;
    logic [4:0]      count;
    logic            head_valid;
    logic [3:0]      head_index;
    logic            head2_valid;
    logic [3:0]      head2_index;
    logic [3:0]      last_index;
    logic            last_open;
    logic            table_full;
  } summary_t;

  localparam summary_t EMPTY_SUMMARY = '{
      is_current: '0,
      old_count: '0,
      open_count: '0,
      count: '0,
      head_valid: 1'b0,
      head_index: 4'd0,
      head2_valid: 1'b0,
      head2_index: 4'd1,
      last_index: 4'(GAPS - 1),
      last_open: 1'b0,
      table_full: 1'b0
  };

  summary_t live_summary;
  summary_t commit_summary;

  assign live_summary = '{
          is_current: is_current,
          old_count: old_count,
          open_count: open_count,
          count: gap.count,
          head_valid: head_valid,
          head_index: head_index,
          head2_valid: head2_valid,
          head2_index: head2_index,
          last_index: last_index,
          last_open: last_open,
          table_full: table_full
      };

  always_ff @(posedge clk) begin
    if (!rst_n) commit_summary <= EMPTY_SUMMARY;
    else if (stage == STAGE_COMPARE) commit_summary <= gap.clear ? EMPTY_SUMMARY : live_summary;
  end

  // Gap events
  logic window_empty;
  event_e ev_q;
  logic [3:0] ev_index_q;
  logic ev_hold;
  // The live declaration is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic declare_due;
  /* verilator lint_on UNUSEDSIGNAL */
  logic commit_declare_due;
  logic [GAPS-1:0] give_up_q;
  logic [GAPS-1:0] publish_q;
  logic closing_q;
  logic abandon_wait_q;

  assign window_empty = (flight_lo == next_seq);

  pfh_seq_event u_event (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (fcfg.enable),
      .policy            (fcfg.policy),
      .give_back         (give_back),
      .fencing           (fencing),
      .session_valid     (session_valid),
      .session_ending    (session_ending),
      .pending           (pending),
      .table_full_pending(table_full_pending),
      .quota_count       (quota_count),
      .parked_valid      (parked_valid),
      .window_empty      (window_empty),
      .load_stage        (stage == STAGE_LOAD),
      .commit_stage      (stage == STAGE_COMMIT),
      .is_current        (is_current),
      .old_count         (old_count),
      .head_valid        (head_valid),
      .head_index        (head_index),
      .gap_state         (gap.state),
      .gap_abandon_due   (gap.abandon_due),
      .gap_hold_due      (gap.hold_due),
      .gap_owed          (gap.owed),
      .gap_req_room      (gap.req_room),
      .gap_boundary_due  (gap.boundary_due),
      .commit_old_count  (commit_summary.old_count),
      .commit_head_valid (commit_summary.head_valid),
      .commit_head_index (commit_summary.head_index),
      .ev_q              (ev_q),
      .ev_index_q        (ev_index_q),
      .ev_hold           (ev_hold),
      .declare_due       (declare_due),
      .commit_declare_due(commit_declare_due),
      .give_up_q         (give_up_q),
      .publish_q         (publish_q),
      .closing_q         (closing_q),
      .abandon_wait_q    (abandon_wait_q)
  );

  // Command queue and flush
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic push0;
  logic push1;
  cmd_t push0_cmd;
  cmd_t push1_cmd;
  logic queue_room;
  logic end_room;
  logic end_may_push;
  logic extend_ready;
  logic queue_extend;
  blk_t queue_last_tail;
  logic flush_capture;
  logic flush_active;
  logic flush_done;

  // An end report pushes at most one command, a fence after a short end or the drain behind a
  // closed fill. The framer holds the feed path until its report is taken, and a drain command
  // stays in the scheduler until the last packet of its run has reported, so an end report must
  // never wait for room that only that drain can free. Decisions leave two entries for it, and a
  // report that cannot push is taken even when the queue is full.
  assign end_may_push = !end_rep.report.fence && !fencing &&
      (end_rep.report.short_end || (head_valid && (gap.state[head_index] == GAP_FILLING)));
  assign end_room = (queue_count < QUEUE_CNT_W'(QUEUE_DEPTH)) || !end_may_push;

  // Hold back the next out-of-order short end until the abandoned-gap record of the last one is
  // queued. The framer popped that packet's command, so the record always finds an entry.
  logic end_blocked;

  assign end_blocked = lost_valid && end_rep.report.short_end && !end_rep.report.fence &&
      (!end_rep.report.from_store || end_rep.report.out_of_order);

  // Job selection in the load stage
  logic ref_stale;
  logic start_end;
  logic start_event;
  logic start_lost;
  logic start_packet;

  always_comb begin
    start_end    = 1'b0;
    start_event  = 1'b0;
    start_lost   = 1'b0;
    start_packet = 1'b0;
    // Take end reports during a flush too, because the framer holds the packet it is finishing
    // until its report is taken, and the flush waits for room that the scheduler frees only
    // after that packet. A disabled feed's report pushes at most a fence, which is discarded.
    if ((stage == STAGE_LOAD) && !flush_capture && end_rep.valid && !end_blocked) begin
      start_end = end_room;
    end else if ((stage == STAGE_LOAD) && !flush_active && !flush_capture) begin
      if (lost_valid) start_lost = (queue_count < QUEUE_CNT_W'(QUEUE_DEPTH));
      else if (queue_room && (ev_q != EV_NONE)) start_event = 1'b1;
      else if (queue_room && sel_valid && eligible[sel_pos] && !sel_overtaken && !fencing &&
               !ev_hold && !ref_stale)
        start_packet = 1'b1;
    end
  end

  assign end_rep.ready = start_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= STAGE_LOAD;
      job   <= JOB_PACKET;
    end else begin
      unique case (stage)
        STAGE_LOAD: begin
          if (start_end) job <= JOB_END;
          else if (start_event || start_lost) job <= JOB_EVENT;
          else job <= JOB_PACKET;
          if (start_end || start_event || start_lost || start_packet) stage <= STAGE_COMPARE;
        end
        STAGE_COMPARE: stage <= STAGE_COMMIT;
        default: stage <= STAGE_LOAD;
      endcase
    end
  end

  // Load stage: packet range, end report or event entry
  src_t cur_src;
  logic [SRC_POS_W-1:0] cur_pos;
  assign cur_pos = SRC_POS_W'(cur_src);
  // Stamp, feed and side are used only by the selection
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_desc_t cur;
  seq_t cur_ext;
  seq_t cur_a;
  seq_t cur_b;
  logic cur_first_decision;
  logic [QUOTA_W-1:0] cur_blocks;
  end_report_t rep;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t rep_end;
  seq_t rep_stop;
  event_e cur_ev;
  logic [3:0] cur_index;

  always_ff @(posedge clk) begin
    if (start_packet) begin
      seq_t ext;
      idx_t start_idx;
      start_idx = cont_valid[sel_pos] ? cont_idx[sel_pos] : '0;
      ext = sel_desc.seq_wide ? sel_desc.seq : sel_ref + {{32{sel_delta[31]}}, sel_delta};
      cur_src <= sel_src;
      cur <= sel_desc;
      cur_ext <= ext;
      if (fcfg.numbering == NUMBER_PER_PACKET) begin
        cur_a <= ext;
        cur_b <= ext + 1'b1;
      end else begin
        cur_a <= ext + seq_t'(start_idx);
        cur_b <= ext + seq_t'(sel_desc.count);
      end
      cur_first_decision <= !cont_valid[sel_pos];
      cur_blocks <= QUOTA_W'((sel_desc.pay_len + len_t'(HELD_DESC_BYTES + BLOCK_BYTES - 1)) >>
                             $clog2(
          BLOCK_BYTES
      ));
    end
    if (start_end) begin
      rep <= end_rep.report;
      if (fcfg.numbering == NUMBER_PER_PACKET) begin
        rep_end  <= end_rep.report.seq + seq_t'(end_rep.report.next_idx > end_rep.report.last_idx);
        rep_stop <= end_rep.report.seq + 1'b1;
      end else begin
        rep_end <= end_rep.report.seq +
            seq_t'(idx_t'(end_rep.report.next_idx - end_rep.report.first_idx));
        rep_stop <= end_rep.report.seq +
            seq_t'(idx_t'(end_rep.report.last_idx - end_rep.report.first_idx)) + 1'b1;
      end
    end
    if (start_lost) begin
      cur_ev <= EV_LOST;
      cur_index <= '0;
    end
    if (start_event) begin
      cur_ev <= ev_q;
      cur_index <= ((ev_q == EV_TABLE_FULL) || (ev_q == EV_SESSION_END)) ? 4'd0 :
          (((ev_q == EV_PUB_ABANDON) || (ev_q == EV_REQUEST)) ? ev_index_q : head_index);
    end
  end

  // Compare stage, 64-bit compares in their own cycle
  logic [GAPS-1:0] g0_lt_a;
  logic [GAPS-1:0] b_lt_g1;
  logic top_useful;
  logic top_gap;
  logic top_clip;
  logic window_hit;
  logic cut_busy;
  logic drain_busy;
  logic in_flight;
  logic in_abandoned;
  logic parked_hit;
  logic new_useful;
  logic new_gap;
  logic new_clip;
  logic same_session;
  logic new_session_hit;
  logic prev_session_hit;
  logic fits;
  logic over_high_water;
  logic rep_in_order;
  logic rep_closes_fill;
  logic flight_at_next;
  seq_t act_count;
  logic [QUOTA_W:0] after_store;

  // High-word difference of a gap bound and the base unit, with the cases that a borrow from the
  // low words can carry across the sign
  typedef struct packed {
    logic sign;
    logic odd;
    logic near_zero;
    logic near_half;
  } high_diff_t;

  function automatic high_diff_t high_diff(logic [31:0] bound, logic [31:0] base);
    logic [31:0] diff;
    high_diff_t result;
    diff = bound - base;
    result.sign = diff[31];
    result.odd = diff[0];
    result.near_zero = (diff[31:1] == '0);
    result.near_half = (diff[31:1] == {1'b1, 30'd0});
    return result;
  endfunction

  // Bound precedes a unit whose high word is the base plus step, borrow set when the bound's low
  // word is below the unit's
  function automatic logic bound_first(high_diff_t high, logic step, logic borrow);
    unique case ({1'b0, step} + {1'b0, borrow})
      2'd0: return high.sign;
      2'd1: return (high.near_zero && !high.odd) || (high.sign && !(high.near_half && !high.odd));
      default: return high.near_zero || (high.sign && !high.near_half);
    endcase
  endfunction

  // Unit precedes the bound, borrow set when the unit's low word is below the bound's
  function automatic logic unit_first(high_diff_t high, logic step, logic borrow);
    unique case ({1'b0, step} - {1'b0, borrow})
      2'd0: return (!high.sign && !(high.near_zero && !high.odd)) || (high.near_half && !high.odd);
      2'd1: return (!high.sign && !high.near_zero) || high.near_half;
      default: return !high.sign;
    endcase
  endfunction

  assign after_store = (QUOTA_W + 1)'(held_blocks) + (QUOTA_W + 1)'(cur_blocks);

  // Measure half the range from the start of the oldest gap while its in-order fill is in flight.
  // P has already moved to the end of that gap, which still counts as open until the fill ends.
  logic filling;
  seq_t half_base;

  always_comb begin
    filling = 1'b0;
    for (int i = 0; i < GAPS; i++) begin
      if (is_current[i] && (gap.state[i] == GAP_FILLING)) filling = 1'b1;
    end
  end

  assign half_base = filling ? fill_first : next_seq;

  // Useful units past the highest seen unit, measured from a base point, the half-range base or
  // the pending session's first unit. A unit 2^63 or more past the base precedes it and counts as
  // emitted, so the run ends at the base plus 2^63, and a highest seen unit that far out leaves
  // none. The packet is less than 2^32 units long, so each compare is exact where it decides.
  typedef struct packed {
    logic useful;
    logic gap;
    logic clip;
  } past_top_t;

  function automatic past_top_t past_top(seq_t base, seq_t top, seq_t first, seq_t stop);
    logic first_behind;
    logic stop_behind;
    past_top_t result;
    first_behind = seq_before(first, base);
    stop_behind = seq_before(stop, base);
    result.clip = !first_behind && stop_behind;
    result.gap = !first_behind && seq_before(top, first);
    result.useful = !seq_before(top, base) && !(first_behind && stop_behind) &&
        (seq_before(top, stop) || result.clip);
    return result;
  endfunction

  // Compare every gap bound with the packet on all 64 bits. The high words of the bounds are taken
  // once against a shared base, the packet's first unit or the end of a report. The packet's stop
  // lies less than 2^32 units past its first unit, so its high word is the base or the base plus
  // one.
  logic       [31:0] base_high;
  logic              stop_step;
  logic              base_end;
  logic       [31:0] base_low;
  high_diff_t        first_high[GAPS];
  high_diff_t        stop_high [GAPS];

  // Select the base with a flop of its own, set only when a report or a packet starts, so that
  // synthesis keeps it apart from the job register and its fanout off the job's paths
  always_ff @(posedge clk) begin
    if (!rst_n) base_end <= 1'b0;
    else if (start_end || start_packet) base_end <= start_end;
  end

  assign base_high = base_end ? rep_end[63:32] : cur_a[63:32];
  assign base_low  = base_end ? rep_end[31:0] : cur_a[31:0];
  assign stop_step = (cur_b[63:32] != cur_a[63:32]);

  always_comb begin
    for (int i = 0; i < GAPS; i++) begin
      first_high[i] = high_diff(gap.first[i][63:32], base_high);
      stop_high[i]  = high_diff(gap.stop[i][63:32], base_high);
    end
  end

  // Gaps that the packet's range meets, and the lowest of them
  // Units of a gap under a due give-up declaration count as abandoned already
  logic [GAPS-1:0] meet_d;
  logic [GAPS-1:0] hit_d;
  logic hit_any_d;
  logic [3:0] hit_index_d;
  logic hit_more_d;
  logic hit_any;
  logic [3:0] hit_index;
  logic hit_more;
  logic given_up;
  logic publish_hit;

  // Gap starts before the base unit, the packet's first unit or the end of a report
  logic [GAPS-1:0] first_before_base;

  // A gap can span up to 2^63 units, so the packet's first unit is compared with the gap's stop
  // only when it lies at or past the gap's start, and the packet's stop with the gap's start only
  // when it lies before it.
  always_comb begin
    logic same_session_d;
    logic first_before_b;
    logic a_before_stop;
    same_session_d = (cur.session == session);
    hit_any_d = 1'b0;
    hit_index_d = '0;
    for (int i = GAPS - 1; i >= 0; i--) begin
      first_before_base[i] = bound_first(first_high[i], 1'b0, gap.first[i][31:0] < base_low);
      first_before_b = bound_first(first_high[i], stop_step, gap.first[i][31:0] < cur_b[31:0]);
      a_before_stop = unit_first(stop_high[i], 1'b0, cur_a[31:0] < gap.stop[i][31:0]);
      meet_d[i] = !gap.clear && gap.valid[i] && (gap.newer[i] != same_session_d) &&
          (first_before_base[i] ? a_before_stop : first_before_b) &&
          (gap.state[i] != GAP_FILLING);
      hit_d[i] = meet_d[i] && !give_up_q[i];
      if (hit_d[i]) begin
        hit_any_d   = 1'b1;
        hit_index_d = 4'(i);
      end
    end
    hit_more_d = 1'b0;
    for (int i = 0; i < GAPS; i++) begin
      if (hit_d[i] && (4'(i) > hit_index_d)) hit_more_d = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage == STAGE_COMPARE) begin
      // An end report takes the first-bound compare against its end
      for (int i = 0; i < GAPS; i++) begin
        g0_lt_a[i] <= first_before_base[i];
        b_lt_g1[i] <= unit_first(stop_high[i], stop_step, cur_b[31:0] < gap.stop[i][31:0]);
      end
      hit_any <= hit_any_d;
      hit_index <= hit_index_d;
      hit_more <= hit_more_d;
      given_up <= |(meet_d & give_up_q);
      parked_hit <= parked_valid && seq_before(cur_a, parked_stop) &&
          seq_before(parked_first, cur_b);
      publish_hit <= |(hit_d & publish_q);
      {top_useful, top_gap, top_clip} <= past_top(half_base, top_seq, cur_a, cur_b);
      window_hit <= seq_before(
          cur_a, next_seq
      ) && seq_before(
          flight_lo, cur_b
      ) && (flight_lo != next_seq);
      cut_busy <= seq_before(flight_lo, cut_top);
      drain_busy <= seq_before(flight_lo, drain_top) || (stored_out_of_order != '0);
      {new_useful, new_gap, new_clip} <= past_top(new_first, new_next, cur_a, cur_b);
      same_session <= (cur.session == session);
      new_session_hit <= pending && (cur.session == new_session);
      prev_session_hit <= prev_session_valid && (cur.session == prev_session);
      fits <= (after_store <= (QUOTA_W + 1)'(quota));
      over_high_water <= ((after_store + (QUOTA_W + 1)'(fcfg.high_water)) > (QUOTA_W + 1)'(quota));
      rep_in_order <= !seq_before(rep.seq, flight_lo) && seq_before(rep.seq, next_seq);
      rep_closes_fill <= head_valid && (gap.state[head_index] == GAP_FILLING) &&
          (rep_end == gap.stop[head_index]);
      flight_at_next <= (flight_lo == next_seq);
      act_count <= ((cur_ev == EV_PARKED) ? parked_stop : gap.stop[cur_index]) -
          ((cur_ev == EV_PARKED) ? parked_first : gap.first[cur_index]);
    end
  end

  // Table place of the range an out-of-order emit gives back. The range shares no unit with any
  // entry, so the first entry whose start does not precede its end lies beyond it.
  logic [3:0] rep_index;

  always_comb begin
    rep_index = commit_summary.old_count[3:0];
    for (int i = GAPS - 1; i >= 0; i--) begin
      if (commit_summary.is_current[i] && !g0_lt_a[i]) rep_index = 4'(i);
    end
  end

  // Defer only behind an in-order cut-through packet, the one kind decided before its frame is
  // checked. Waiting for a long drain would overflow the copy's line FIFO.
  assign in_flight = window_hit && cut_busy;

  // Commit stage

  logic packet_commit;
  logic end_commit;
  logic event_commit;

  assign packet_commit = (stage == STAGE_COMMIT) && (job == JOB_PACKET);
  assign end_commit    = (stage == STAGE_COMMIT) && (job == JOB_END);
  // An event is dropped in the first disabled cycle so that the flush sees the runs it would move
  assign event_commit  = (stage == STAGE_COMMIT) && (job == JOB_EVENT) && fcfg.enable;

  // Packet classification
  logic fill_start;
  logic fill_stop;
  seq_t run_first;
  seq_t run_stop;
  logic run_more;
  outcome_e outcome;
  run_e run;
  drop_e drop_kind;
  logic need_insert;
  idx_t run_first_idx;
  idx_t run_last_idx;
  seq_t run_seq;
  flags_t run_flags;

  pfh_seq_decide u_decide (
      .gap_state(gap.state),
      .gap_first(gap.first),
      .gap_stop(gap.stop),
      .hit_any(hit_any),
      .hit_index(hit_index),
      .hit_more(hit_more),
      .b_lt_g1(b_lt_g1),
      .cur(cur),
      .cur_a(cur_a),
      .cur_b(cur_b),
      .cur_ext(cur_ext),
      .fcfg(fcfg),
      .fits(fits),
      .g0_lt_a(g0_lt_a),
      .head_index(commit_summary.head_index),
      .head_valid(commit_summary.head_valid),
      .held_blocks(held_blocks),
      .in_abandoned(in_abandoned || given_up || parked_hit),
      .in_flight(in_flight),
      .drain_busy(drain_busy),
      .new_useful(new_useful),
      .new_gap(new_gap),
      .new_clip(new_clip),
      .new_first(new_first),
      .new_next(new_next),
      .new_session_hit(new_session_hit),
      .new_valid(new_valid),
      .pending(pending),
      .prev_session_hit(prev_session_hit),
      .same_session(same_session),
      .session_valid(session_valid),
      .table_full(commit_summary.table_full),
      .top_useful(top_useful),
      .top_gap(top_gap),
      .top_clip(top_clip),
      .top_seq(top_seq),
      .half_base(half_base),
      .cur_room(verdict.room[cur_pos]),
      .cur_tail_done(desc.tail_done[cur_pos]),
      .cur_frame_error(desc.frame_error[cur_pos]),
      .handle_valid(store.handle_valid),
      .hold_back(commit_declare_due),
      .publish_hit(publish_hit),
      .closing(closing_q),
      .abandon_wait(abandon_wait_q),
      .fill_start(fill_start),
      .fill_stop(fill_stop),
      .run_first(run_first),
      .run_stop(run_stop),
      .run_more(run_more),
      .outcome(outcome),
      .run(run),
      .drop_kind(drop_kind),
      .need_insert(need_insert),
      .run_first_idx(run_first_idx),
      .run_last_idx(run_last_idx),
      .run_seq(run_seq),
      .run_flags(run_flags)
  );

  // Commit stage next state
  seq_t next_seq_d;
  seq_t top_seq_d;
  seq_t flight_lo_d;
  logic list_valid_d;
  blk_t list_tail_d;
  logic fencing_d;
  logic give_back_d;
  logic [4:0] quota_count_d;
  logic table_full_pending_d;
  logic lost_set;
  logic park_set;
  logic session_ending_d;
  logic abandon_set;
  seq_t abandon_first_d;
  seq_t abandon_stop_d;
  logic session_open;
  logic session_start;
  logic table_clear;
  logic new_open;
  logic session_switch;
  logic new_append;
  logic new_head_set;
  seq_t new_next_d;
  logic pop;
  logic verdict_push;
  verdict_t verdict_d;
  logic take_handle;
  logic link0_valid;
  blk_t link0_from;
  blk_t link0_to;
  logic link1_valid;
  blk_t link1_from;
  blk_t link1_to;
  logic set_defer;
  logic set_wait;
  logic set_cont;
  logic clear_defer;
  cnt_evt_t feed_event;
  cnt_evt_t src_event;
  seq_t start_seq;

  pfh_seq_commit u_commit (
      .gap(gap),
      .table_clear(table_clear),
      .abandoned_first(abandoned_first),
      .abandoned_stop(abandoned_stop),
      .act_count(act_count),
      .cur(cur),
      .cur_blocks(cur_blocks),
      .cur_ev(cur_ev),
      .cur_ext(cur_ext),
      .cur_first_decision(cur_first_decision),
      .cur_index(cur_index),
      .cur_src(cur_src),
      .drop_kind(drop_kind),
      .end_commit(end_commit),
      .event_commit(event_commit),
      .fcfg(fcfg),
      .fencing(fencing),
      .fill_start(fill_start),
      .fill_stop(fill_stop),
      .flight_at_next(flight_at_next),
      .flight_lo(flight_lo),
      .give_back(give_back),
      .head2_index(commit_summary.head2_index),
      .head2_valid(commit_summary.head2_valid),
      .head_index(commit_summary.head_index),
      .head_valid(commit_summary.head_valid),
      .hit_index(hit_index),
      .last_index(commit_summary.last_index),
      .old_count(commit_summary.old_count),
      .last_open(commit_summary.last_open),
      .list_tail(list_tail),
      .list_valid(list_valid),
      .need_insert(need_insert),
      .new_first(new_first),
      .new_head(new_head),
      .new_list_valid(new_list_valid),
      .new_next(new_next),
      .new_session(new_session),
      .new_session_hit(new_session_hit),
      .new_tail(new_tail),
      .new_valid(new_valid),
      .next_seq(next_seq),
      .outcome(outcome),
      .over_high_water(over_high_water),
      .packet_commit(packet_commit),
      .pending(pending),
      .quota_count(quota_count),
      .open_count(commit_summary.open_count),
      .parked_valid(parked_valid),
      .parked_first(parked_first),
      .parked_stop(parked_stop),
      .parked_next_valid(parked_next_valid),
      .parked_next(parked_next),
      .rep(rep),
      .rep_closes_fill(rep_closes_fill),
      .rep_end(rep_end),
      .rep_stop(rep_stop),
      .rep_index(rep_index),
      .rep_in_order(rep_in_order),
      .run(run),
      .run_first(run_first),
      .run_first_idx(run_first_idx),
      .run_flags(run_flags),
      .run_last_idx(run_last_idx),
      .run_more(run_more),
      .run_seq(run_seq),
      .run_stop(run_stop),
      .session(session),
      .session_ending(session_ending),
      .session_valid(session_valid),
      .table_full(commit_summary.table_full),
      .table_count(commit_summary.count),
      .table_full_pending(table_full_pending),
      .top_seq(top_seq),
      .cur_room(verdict.room[cur_pos]),
      .store_handle(store.handle),
      .next_seq_d(next_seq_d),
      .top_seq_d(top_seq_d),
      .flight_lo_d(flight_lo_d),
      .list_valid_d(list_valid_d),
      .list_tail_d(list_tail_d),
      .fencing_d(fencing_d),
      .give_back_d(give_back_d),
      .quota_count_d(quota_count_d),
      .table_full_pending_d(table_full_pending_d),
      .lost_set(lost_set),
      .park_set(park_set),
      .session_ending_d(session_ending_d),
      .abandon_set(abandon_set),
      .abandon_first_d(abandon_first_d),
      .abandon_stop_d(abandon_stop_d),
      .session_open(session_open),
      .session_start(session_start),
      .new_open(new_open),
      .session_switch(session_switch),
      .new_append(new_append),
      .new_head_set(new_head_set),
      .new_next_d(new_next_d),
      .pop(pop),
      .verdict_push(verdict_push),
      .verdict_d(verdict_d),
      .take_handle(take_handle),
      .link0_valid(link0_valid),
      .link0_from(link0_from),
      .link0_to(link0_to),
      .link1_valid(link1_valid),
      .link1_from(link1_from),
      .link1_to(link1_to),
      .set_defer(set_defer),
      .set_wait(set_wait),
      .set_cont(set_cont),
      .clear_defer(clear_defer),
      .feed_event(feed_event),
      .src_event(src_event),
      .start_seq(start_seq),
      .push0(push0),
      .push1(push1),
      .push0_cmd(push0_cmd),
      .push1_cmd(push1_cmd)
  );

  // Skip packets for one cycle after a session opens, starts to change or switches. The selection
  // registered its extension reference in the commit cycle, from the old session's pointer.
  always_ff @(posedge clk) begin
    if (!rst_n) ref_stale <= 1'b0;
    else ref_stale <= session_open || new_open || session_switch;
  end

  // Append in-order stores and stored fills of the oldest gap to the newest queued drain
  logic extend_request;
  logic stored_published_add;
  logic stored_published_end;

  assign extend_request = packet_commit && (outcome == OUT_STORE) &&
      ((run == RUN_IN_ORDER) || (run == RUN_HEAD_FILL));
  assign queue_extend = extend_request && extend_ready;
  assign stored_published_add = packet_commit && (outcome == OUT_STORE) && (run == RUN_PUBLISHED);
  assign stored_published_end = end_commit && rep.from_store && rep.out_of_order && !rep.fence;

  // Feed state registers
  always_ff @(posedge clk) begin
    if (!rst_n || !fcfg.enable) begin
      next_seq <= '0;
      top_seq <= '0;
      flight_lo <= '0;
      cut_top <= '0;
      drain_top <= '0;
      fill_first <= '0;
      stored_out_of_order <= '0;
      session <= '0;
      session_valid <= 1'b0;
      prev_session <= '0;
      prev_session_valid <= 1'b0;
      pending <= 1'b0;
      new_session <= '0;
      new_valid <= 1'b0;
      new_next <= '0;
      new_first <= '0;
      new_list_valid <= 1'b0;
      new_head <= '0;
      new_tail <= '0;
      list_valid <= 1'b0;
      list_tail <= '0;
      fencing <= 1'b0;
      give_back <= 1'b0;
      quota_count <= '0;
      table_full_pending <= 1'b0;
      session_ending <= 1'b0;
      lost_valid <= 1'b0;
      parked_valid <= 1'b0;
    end else begin
      next_seq <= next_seq_d;
      top_seq <= top_seq_d;
      flight_lo <= flight_lo_d;
      list_valid <= list_valid_d;

      // Track the end of the newest in-order cut-through packet. A pointer that moves back or
      // restarts leaves none in flight. While none is in flight the end follows the flight window,
      // so that it stays less than 2^63 units behind a pointer that moves by up to 2^63.
      if (packet_commit && (outcome == OUT_EMIT) && (run != RUN_PUBLISHED)) begin
        cut_top <= run_stop;
      end else if (session_open || session_switch || (event_commit && (cur_ev == EV_GIVE_BACK)) ||
                   ((stage == STAGE_COMMIT) && !cut_busy)) begin
        cut_top <= flight_lo_d;
      end

      // Track the end of the newest drain of held packets in order
      if (push1 || extend_request) begin
        drain_top <= next_seq_d;
      end else if (session_open || session_switch || (event_commit && (cur_ev == EV_GIVE_BACK))) begin
        drain_top <= flight_lo_d;
      end

      // Keep the start of a gap whose in-order fill is in flight
      if (packet_commit && (outcome == OUT_EMIT) && (run == RUN_HEAD_FILL) && fill_stop) begin
        fill_first <= run_first;
      end

      // Count stored out-of-order fills until they end, as they drain outside the flight window
      if (stored_published_add) begin
        stored_out_of_order <= stored_out_of_order + 1'b1;
      end else if (stored_published_end) begin
        stored_out_of_order <= stored_out_of_order - 1'b1;
      end

      list_tail <= list_tail_d;
      fencing <= fencing_d;
      give_back <= give_back_d;
      quota_count <= quota_count_d;
      table_full_pending <= table_full_pending_d;
      session_ending <= session_ending_d;

      if (lost_set) lost_valid <= 1'b1;
      else if (event_commit && (cur_ev == EV_LOST)) lost_valid <= 1'b0;

      if (park_set) parked_valid <= 1'b1;
      else if (event_commit && (cur_ev == EV_PARKED)) parked_valid <= 1'b0;

      if (session_open) begin
        session <= cur.session;
        session_valid <= 1'b1;
      end

      if (session_start) begin
        pending <= 1'b1;
        new_session <= cur.session;
        new_valid <= 1'b0;
        new_list_valid <= 1'b0;
      end

      if (new_open) begin
        new_valid <= 1'b1;
        new_next  <= start_seq;
        new_first <= start_seq;
      end

      if (new_append) begin
        new_next <= new_next_d;
        new_list_valid <= 1'b1;
        new_tail <= store.handle;
        if (!new_list_valid) new_head <= store.handle;
      end
      if (new_head_set) new_head <= store.handle;

      if (session_switch) begin
        prev_session <= session;
        prev_session_valid <= 1'b1;
        session <= new_session;
        pending <= 1'b0;
        new_valid <= 1'b0;
        new_list_valid <= 1'b0;
      end
    end
  end

  // Parked gap, entry 0 when it was freed. Given-back units in front of it move its start.
  always_ff @(posedge clk) begin
    if (park_set) begin
      parked_first <= gap.first[0];
      parked_stop <= gap.stop[0];
      parked_next_valid <= gap.next_valid[0];
      parked_next <= gap.next[0];
    end else if (event_commit && (cur_ev == EV_GIVE_BACK) && parked_valid) begin
      parked_first <= flight_lo;
    end
  end

  pfh_seq_abandoned #(
      .RANGES(ABANDONED_RANGES)
  ) u_abandoned (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (fcfg.enable),
      .set         (abandon_set),
      .set_first   (abandon_first_d),
      .set_stop    (abandon_stop_d),
      .clear       (session_switch),
      .compare     (stage == STAGE_COMPARE),
      .cur_a       (cur_a),
      .cur_b       (cur_b),
      .newest_first(abandoned_first),
      .newest_stop (abandoned_stop),
      .hit         (in_abandoned)
  );

  // Held run behind a parked gap for the flush, up to the oldest gap left or the end of the list
  logic parked_run;
  blk_t parked_tail;

  assign parked_run = parked_valid && parked_next_valid &&
      (head_valid ? gap.prev_valid[head_index] : list_valid);
  assign parked_tail = head_valid ? gap.prev[head_index] : list_tail;

  pfh_seq_queue #(
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .DECIDE_LEVEL(DECIDE_LEVEL)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (fcfg.enable),
      .cmd           (cmd),
      .push0         (push0),
      .push1         (push1),
      .push0_cmd     (push0_cmd),
      .push1_cmd     (push1_cmd),
      .extend_request(extend_request),
      .extend_tail   (push0_cmd.tail),
      .load_stage    (stage == STAGE_LOAD),
      .start_end     (start_end),
      .gap_valid     (gap.valid),
      .gap_newer     (gap.newer),
      .gap_next_valid(gap.next_valid),
      .gap_prev_valid(gap.prev_valid),
      .gap_next      (gap.next),
      .gap_prev      (gap.prev),
      .is_unpub      (is_unpub),
      .list_valid    (list_valid),
      .list_tail     (list_tail),
      .parked_run    (parked_run),
      .parked_head   (parked_next),
      .parked_tail   (parked_tail),
      .pending       (pending),
      .new_list_valid(new_list_valid),
      .new_head      (new_head),
      .new_tail      (new_tail),
      .queue_count   (queue_count),
      .queue_room    (queue_room),
      .extend_ready  (extend_ready),
      .last_tail     (queue_last_tail),
      .flush_capture (flush_capture),
      .flush_active  (flush_active),
      .flush_done    (flush_done)
  );

  assign table_clear = (!fcfg.enable && !flush_capture && !flush_active) || flush_done;

  // Held blocks, kept across a disable because drained blocks still come back
  // Both sums are formed ahead of take_handle, which arrives late from the commit stage.
  logic [QUOTA_W-1:0] held_kept;
  logic [QUOTA_W-1:0] held_taken;

  assign held_kept  = held_blocks - (store.handback_valid ? store.handback_blocks : '0);
  assign held_taken = held_kept + cur_blocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_blocks <= '0;
    end else begin
      held_blocks <= take_handle ? held_taken : held_kept;
    end
  end

  pfh_seq_order #(
      .NUM_SRC      (NUM_SRC),
      .RECENT_CYCLES(RECENT_CYCLES),
      .RCV_LAG      (RCV_LAG)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .feed_index   (feed_index),
      .enable       (fcfg.enable),
      .now          (cycle),
      .head_valid   (desc.head_valid),
      .head         (desc.head),
      .tail_done    (desc.tail_done),
      .next_valid   (desc.next_valid),
      .next_feed    (desc.next_feed),
      .next_stamp   (desc.next_stamp),
      .room         (verdict.room),
      .older        (older),
      .earlier      (earlier),
      .sel_pos      (sel_pos),
      .cur_pos      (cur_pos),
      .packet_commit(packet_commit),
      .set_defer    (set_defer),
      .set_wait     (set_wait),
      .set_cont     (set_cont),
      .clear_defer  (clear_defer),
      .end_compare  ((stage == STAGE_COMPARE) && (job == JOB_END)),
      .pop          (pop),
      .run_last_idx (run_last_idx),
      .eligible     (eligible),
      .sel_overtaken(sel_overtaken),
      .cont_valid   (cont_valid),
      .cont_idx     (cont_idx)
  );

  // Outputs
  logic pop_q;
  src_t pop_src_q;
  logic verdict_q;
  src_t verdict_src_q;
  verdict_t verdict_data_q;
  logic link1_pending;
  blk_t link1_from_q;
  blk_t link1_to_q;
  cnt_evt_t feed_event_q;
  cnt_evt_t src_event_q;
  src_t event_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_q <= 1'b0;
      verdict_q <= 1'b0;
      link1_pending <= 1'b0;
      feed_event_q <= '0;
      src_event_q <= '0;
    end else begin
      pop_q <= pop;
      verdict_q <= verdict_push;
      link1_pending <= link1_valid;
      feed_event_q <= feed_event;
      src_event_q <= src_event;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_src_q <= '0;
      verdict_src_q <= '0;
      verdict_data_q <= '0;
      link1_from_q <= '0;
      link1_to_q <= '0;
      event_src_q <= '0;
    end else begin
      pop_src_q <= cur_src;
      verdict_src_q <= cur_src;
      event_src_q <= cur_src;
      if (verdict_push) begin
        verdict_data_q <= verdict_d;
        verdict_data_q.feed <= feed_index;
      end
      link1_from_q <= link1_from;
      link1_to_q   <= link1_to;
    end
  end

  assign desc_pop.valid = pop_q;
  assign desc_pop.src = pop_src_q;
  assign feed_verdict.valid = verdict_q;
  assign feed_verdict.src = verdict_src_q;
  assign feed_verdict.verdict = verdict_data_q;

  // Register the link writes, the second one cycle after the first. The write address comes
  // late from the commit stage and would otherwise run on into the store's link RAM. A drain
  // reaches the store reader three cycles after its commit at the earliest, after both writes.
  logic link_valid_q;
  blk_t link_from_q;
  blk_t link_to_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_from_q  <= '0;
      link_to_q    <= '0;
    end else begin
      link_valid_q <= link0_valid || link1_pending || queue_extend;
      if (queue_extend) begin
        link_from_q <= queue_last_tail;
        link_to_q   <= store.handle;
      end else begin
        link_from_q <= link0_valid ? link0_from : link1_from_q;
        link_to_q   <= link0_valid ? link0_to : link1_to_q;
      end
    end
  end

  assign store.handle_take = take_handle;
  assign store.link_valid = link_valid_q;
  assign store.link_from = link_from_q;
  assign store.link_to = link_to_q;

  assign cnt.feed_events = feed_event_q;
  assign cnt.src_events = src_event_q;
  assign cnt.src = event_src_q;

  assign status.held_blocks = held_blocks;
  assign status.direct = !head_valid && (held_blocks == '0);
  // Report the lowest unit not yet committed, the start of the oldest unpublished gap if any
  assign status.next_seq = head_valid ? gap.first[head_index] : next_seq;
  assign status.session = session;
  assign status.open_gaps = gap.count;
  // Packet decisions of a disabled feed only drop, so only an end report in flight counts as work
  assign status.busy = flush_capture || flush_active || (queue_count != '0) ||
      (held_blocks != '0) || ((stage != STAGE_LOAD) && (job == JOB_END));

endmodule
