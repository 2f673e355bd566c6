// Tracker commit stage

module pfh_seq_commit
  import pfh_pkg::*;
  import pfh_seq_pkg::*;
(
    pfh_gap_if.tracker gap,
    input logic table_clear,

    input seq_t abandoned_first,
    input seq_t abandoned_stop,
    input seq_t act_count,
    input pkt_desc_t cur,
    input logic [QUOTA_W-1:0] cur_blocks,
    input event_e cur_ev,
    input seq_t cur_ext,
    input logic cur_first_decision,
    input logic [3:0] cur_index,
    input src_t cur_src,
    input drop_e drop_kind,
    input logic end_commit,
    input logic event_commit,
    input feed_cfg_t fcfg,
    input logic fencing,
    input logic fill_start,
    input logic fill_stop,
    input logic flight_at_next,
    input seq_t flight_lo,
    input logic give_back,
    input logic [3:0] head2_index,
    input logic head2_valid,
    input logic [3:0] head_index,
    input logic head_valid,
    input logic [3:0] hit_index,
    input logic [3:0] last_index,
    input logic [4:0] old_count,
    input logic last_open,
    input blk_t list_tail,
    input logic list_valid,
    input logic need_insert,
    input seq_t new_first,
    input blk_t new_head,
    input logic new_list_valid,
    input seq_t new_next,
    input session_t new_session,
    input logic new_session_hit,
    input blk_t new_tail,
    input logic new_valid,
    input seq_t next_seq,
    input outcome_e outcome,
    input logic over_high_water,
    input logic packet_commit,
    input logic pending,
    input logic [4:0] quota_count,
    input logic [4:0] open_count,
    input logic parked_valid,
    input seq_t parked_first,
    input seq_t parked_stop,
    input logic parked_next_valid,
    input blk_t parked_next,
    // Only the fence and short-end flags of the report are used
    /* verilator lint_off UNUSEDSIGNAL */
    input end_report_t rep,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rep_closes_fill,
    input seq_t rep_end,
    input seq_t rep_stop,
    input logic [3:0] rep_index,
    input logic rep_in_order,
    input run_e run,
    input seq_t run_first,
    input idx_t run_first_idx,
    input flags_t run_flags,
    input idx_t run_last_idx,
    input logic run_more,
    input seq_t run_seq,
    input seq_t run_stop,
    input session_t session,
    input logic session_ending,
    input logic session_valid,
    input logic table_full,
    input logic [4:0] table_count,
    input logic table_full_pending,
    input seq_t top_seq,
    input logic cur_room,
    input blk_t store_handle,

    output seq_t next_seq_d,
    output seq_t top_seq_d,
    output seq_t flight_lo_d,
    output logic list_valid_d,
    output blk_t list_tail_d,
    output logic fencing_d,
    output logic give_back_d,
    output logic [4:0] quota_count_d,
    output logic table_full_pending_d,
    output logic session_ending_d,
    output logic lost_set,
    output logic park_set,
    output logic abandon_set,
    output seq_t abandon_first_d,
    output seq_t abandon_stop_d,
    output logic session_open,
    output logic session_start,
    output logic new_open,
    output logic session_switch,
    output logic new_append,
    output logic new_head_set,
    output seq_t new_next_d,
    output logic pop,
    output logic verdict_push,
    output verdict_t verdict_d,
    output logic take_handle,
    output logic link0_valid,
    output blk_t link0_from,
    output blk_t link0_to,
    output logic link1_valid,
    output blk_t link1_from,
    output blk_t link1_to,
    output logic set_defer,
    output logic set_wait,
    output logic set_cont,
    output logic clear_defer,
    output cnt_evt_t feed_event,
    output cnt_evt_t src_event,
    output seq_t start_seq,
    output logic push0,
    output logic push1,
    output cmd_t push0_cmd,
    output cmd_t push1_cmd
);

  assign start_seq = fcfg.first_seen ? cur_ext : fcfg.first_seq;

  assign gap.clear = table_clear;
  assign gap.boundary_start = session_start;

  // Packet decision
  seq_t packet_next_seq;
  seq_t packet_top_seq;
  logic packet_list_valid;
  blk_t packet_list_tail;
  logic [4:0] packet_quota_count;
  logic packet_table_full_pending;
  logic packet_session_ending;
  logic packet_push0;
  cmd_t packet_push0_cmd;

  pfh_gap_if packet_gap ();

  assign packet_gap.state = gap.state;
  assign packet_gap.first = gap.first;
  assign packet_gap.stop = gap.stop;
  assign packet_gap.prev_valid = gap.prev_valid;
  assign packet_gap.prev = gap.prev;
  assign packet_gap.next_valid = gap.next_valid;
  assign packet_gap.next = gap.next;
  assign packet_gap.newer = gap.newer;
  assign packet_gap.count = table_count;

  pfh_seq_packet u_packet (
      .gap(packet_gap),
      .packet_commit(packet_commit),
      .outcome(outcome),
      .run(run),
      .drop_kind(drop_kind),
      .cur(cur),
      .fcfg(fcfg),
      .cur_blocks(cur_blocks),
      .cur_first_decision(cur_first_decision),
      .cur_src(cur_src),
      .cur_room(cur_room),
      .fill_start(fill_start),
      .fill_stop(fill_stop),
      .head2_index(head2_index),
      .head2_valid(head2_valid),
      .head_index(head_index),
      .head_valid(head_valid),
      .hit_index(hit_index),
      .last_index(last_index),
      .last_open(last_open),
      .old_count(old_count[3:0]),
      .list_tail(list_tail),
      .list_valid(list_valid),
      .need_insert(need_insert),
      .new_list_valid(new_list_valid),
      .new_next(new_next),
      .new_session_hit(new_session_hit),
      .new_tail(new_tail),
      .next_seq(next_seq),
      .over_high_water(over_high_water),
      .quota_count(quota_count),
      .open_count(open_count),
      .run_first(run_first),
      .run_first_idx(run_first_idx),
      .run_flags(run_flags),
      .run_last_idx(run_last_idx),
      .run_more(run_more),
      .run_seq(run_seq),
      .run_stop(run_stop),
      .session_ending(session_ending),
      .session_valid(session_valid),
      .store_handle(store_handle),
      .table_full(table_full),
      .table_full_pending(table_full_pending),
      .top_seq(top_seq),
      .next_seq_d(packet_next_seq),
      .top_seq_d(packet_top_seq),
      .list_valid_d(packet_list_valid),
      .list_tail_d(packet_list_tail),
      .quota_count_d(packet_quota_count),
      .table_full_pending_d(packet_table_full_pending),
      .session_ending_d(packet_session_ending),
      .session_open(session_open),
      .session_start(session_start),
      .new_open(new_open),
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
      .feed_event(feed_event),
      .push0(packet_push0),
      .push0_cmd(packet_push0_cmd)
  );

  // Pass through the table writes that only a packet makes
  assign gap.nprev_valid = packet_gap.nprev_valid;
  assign gap.nprev_index = packet_gap.nprev_index;
  assign gap.nprev = packet_gap.nprev;
  assign gap.pnext_valid = packet_gap.pnext_valid;
  assign gap.pnext_index = packet_gap.pnext_index;
  assign gap.pnext = packet_gap.pnext;
  assign gap.ins_copy = packet_gap.ins_copy;
  assign gap.ins_prev_valid = packet_gap.ins_prev_valid;
  assign gap.ins_prev = packet_gap.ins_prev;
  assign gap.ins_next_valid = packet_gap.ins_next_valid;
  assign gap.ins_next = packet_gap.ins_next;
  assign gap.ins_newer = packet_gap.ins_newer;

  // Insert record command
  function automatic cmd_t insert_cmd(rec_kind_e kind, cause_e cause, seq_t first,
                                      logic [63:0] count, logic [63:0] aux);
    cmd_t c;
    c = '0;
    c.kind = CMD_INSERT;
    c.src = src_t'(REC_SRC_NONE);
    c.ins.kind = kind;
    c.ins.cause = cause;
    c.ins.first = first;
    c.ins.count = count;
    c.ins.aux = aux;
    return c;
  endfunction

  // End reports and gap events start from the packet decision's values
  always_comb begin
    logic   declare;
    logic   publish;
    logic   owe;
    cause_e cause;

    next_seq_d = packet_next_seq;
    top_seq_d = packet_top_seq;
    flight_lo_d = flight_lo;
    list_valid_d = packet_list_valid;
    list_tail_d = packet_list_tail;
    fencing_d = fencing;
    give_back_d = give_back;
    quota_count_d = packet_quota_count;
    table_full_pending_d = packet_table_full_pending;
    session_ending_d = packet_session_ending;
    abandon_set = 1'b0;
    lost_set = 1'b0;
    park_set = 1'b0;
    abandon_first_d = abandoned_first;
    abandon_stop_d = abandoned_stop;
    session_switch = 1'b0;
    clear_defer = 1'b0;
    src_event = '0;

    push0 = packet_push0;
    push0_cmd = packet_push0_cmd;
    push1 = 1'b0;
    push1_cmd = '0;

    gap.wr_valid = packet_gap.wr_valid;
    gap.wr_index = packet_gap.wr_index;
    gap.wr_state = packet_gap.wr_state;
    gap.wr_first = packet_gap.wr_first;
    gap.wr_stop = packet_gap.wr_stop;
    gap.wr_prev_valid = packet_gap.wr_prev_valid;
    gap.wr_prev = packet_gap.wr_prev;
    gap.wr_next_valid = packet_gap.wr_next_valid;
    gap.wr_next = packet_gap.wr_next;
    gap.wr_owed = 1'b0;
    gap.ins_valid = packet_gap.ins_valid;
    gap.ins_index = packet_gap.ins_index;
    gap.ins_state = packet_gap.ins_state;
    gap.ins_first = packet_gap.ins_first;
    gap.ins_stop = packet_gap.ins_stop;
    gap.ins_owed = 1'b0;
    gap.rm_valid = packet_gap.rm_valid;
    gap.rm_index = packet_gap.rm_index;
    gap.promote = 1'b0;
    gap.req_push = 1'b0;
    gap.req_session = session;
    gap.req_first = '0;
    gap.req_count = '0;

    declare = 1'b0;
    publish = 1'b0;
    owe = 1'b0;
    cause = CAUSE_NONE;

    // End report
    if (end_commit) begin
      clear_defer = 1'b1;
      if (rep.fence) begin
        if (flight_at_next) fencing_d = 1'b0;
        else give_back_d = 1'b1;
      end else begin
        if (rep_in_order && !fencing) flight_lo_d = rep_end;
        if (rep.short_end && !fencing) begin
          fencing_d = 1'b1;
          push0 = 1'b1;
          push0_cmd = '0;
          push0_cmd.kind = CMD_FENCE;
        end else if (rep_closes_fill && rep_in_order && !fencing && fcfg.enable) begin
          declare = 1'b1;
          publish = 1'b0;
          cause   = CAUSE_NONE;
          // The closed gap frees the entry that a waiting 17th gap needs, so declare no other
          table_full_pending_d = 1'b0;
        end

        // Return what an out-of-order emit did not release to its published gap, with fresh
        // deadlines and its request still to send
        if (rep.short_end && !rep_in_order && !table_full && fcfg.enable) begin
          gap.ins_valid = 1'b1;
          gap.ins_index = rep_index;
          gap.ins_state = GAP_PUBLISHED;
          gap.ins_first = rep_end;
          gap.ins_stop  = rep_stop;
          gap.ins_owed  = 1'b1;
        end

        // Give the units up at once when the table is full. The fence already takes this
        // report's queue entry, so the abandoned-gap record follows as its own job.
        if (rep.short_end && !rep_in_order && table_full && fcfg.enable) begin
          lost_set = 1'b1;
          abandon_set = 1'b1;
        end
      end
    end

    // Gap controller event
    if (event_commit) begin
      unique case (cur_ev)
        EV_REQUEST: begin
          gap.req_push = 1'b1;
          gap.req_first = gap.first[cur_index];
          gap.req_count = act_count;
          gap.wr_valid = 1'b1;
          gap.wr_index = cur_index;
          gap.wr_state = (gap.state[cur_index] == GAP_PUBLISHED) ? GAP_PUBLISHED : GAP_REQUESTED;
          gap.wr_first = gap.first[cur_index];
          gap.wr_stop = gap.stop[cur_index];
          gap.wr_prev_valid = gap.prev_valid[cur_index];
          gap.wr_prev = gap.prev[cur_index];
          gap.wr_next_valid = gap.next_valid[cur_index];
          gap.wr_next = gap.next[cur_index];
        end

        EV_GIVE_BACK: begin
          give_back_d = 1'b0;
          fencing_d   = 1'b0;
          next_seq_d  = flight_lo;
          // Open a gap with fresh timers for the given-back units in front of the oldest one. A
          // fill in flight is given back whole and rejoins its gap, which keeps its deadlines so
          // that fills ending short again and again cannot postpone the abandon deadline. A full
          // table also merges into the oldest gap without moving its deadlines. The joined gap is
          // reopened, so that a hold deadline already passed requests the merged units at once.
          // Units given back in front of a parked gap join it instead, and its record gives them
          // up together with the units whose copies it has already dropped as late.
          if (!parked_valid && head_valid &&
              ((gap.state[head_index] == GAP_FILLING) || table_full)) begin
            gap.wr_valid = 1'b1;
            gap.wr_index = head_index;
            gap.wr_state = GAP_OPEN;
            gap.wr_first = flight_lo;
            gap.wr_stop = gap.stop[head_index];
            gap.wr_prev_valid = 1'b0;
            gap.wr_prev = '0;
            gap.wr_next_valid = gap.next_valid[head_index];
            gap.wr_next = gap.next[head_index];
          end else if (!parked_valid && !table_full) begin
            // The old head's front packet has left, so its fills link from the new gap instead
            if (head_valid) begin
              gap.wr_valid = 1'b1;
              gap.wr_index = head_index;
              gap.wr_state = gap.state[head_index];
              gap.wr_first = gap.first[head_index];
              gap.wr_stop = gap.stop[head_index];
              gap.wr_prev_valid = 1'b0;
              gap.wr_prev = '0;
              gap.wr_next_valid = gap.next_valid[head_index];
              gap.wr_next = gap.next[head_index];
            end
            gap.ins_valid = 1'b1;
            gap.ins_index = head_valid ? head_index : old_count[3:0];
            gap.ins_state = GAP_OPEN;
            gap.ins_first = flight_lo;
            gap.ins_stop  = next_seq;
          end else if (!parked_valid) begin
            top_seq_d = flight_lo;
          end
        end

        // Nothing else gives up units before this job, so the newest abandoned range is the lost one
        EV_LOST: begin
          push0 = 1'b1;
          push0_cmd = insert_cmd(REC_ABANDON, CAUSE_TABLE_FULL, abandoned_first,
                                 abandoned_stop - abandoned_first, '0);
        end

        EV_PUB_ABANDON: begin
          push0 = 1'b1;
          push0_cmd = insert_cmd(REC_ABANDON, CAUSE_ABANDON, gap.first[cur_index], act_count, '0);
          gap.rm_valid = 1'b1;
          gap.rm_index = cur_index;
          abandon_set = 1'b1;
        end

        EV_HEAD_ABANDON: begin
          declare = 1'b1;
          cause   = CAUSE_ABANDON;
        end

        // Declare the parked gap and drain the run behind it, up to the oldest gap left
        EV_PARKED: begin
          push0 = 1'b1;
          push0_cmd = insert_cmd(REC_GAP, CAUSE_TABLE_FULL, parked_first, act_count, '0);
          if (parked_next_valid && (head_valid ? gap.prev_valid[head_index] : list_valid)) begin
            push1 = 1'b1;
            push1_cmd = drain_command(parked_next, head_valid ? gap.prev[head_index] : list_tail);
          end
          abandon_set = 1'b1;
          next_seq_d = head_valid ? gap.first[head_index] : top_seq;
          if (!head_valid) list_valid_d = 1'b0;
          flight_lo_d = push1 ? parked_stop : next_seq_d;
        end

        EV_HEAD_PUBLISH: begin
          declare = 1'b1;
          publish = 1'b1;
          cause   = CAUSE_HOLD_EXPIRY;
          if (gap.state[cur_index] == GAP_OPEN) begin
            gap.req_push  = 1'b1;
            gap.req_first = gap.first[cur_index];
            gap.req_count = act_count;
          end
        end

        EV_QUOTA: begin
          quota_count_d = quota_count - 1'b1;
          if (head_valid && (gap.state[cur_index] != GAP_FILLING)) begin
            declare = 1'b1;
            cause = CAUSE_QUOTA;
            publish = (fcfg.policy == POLICY_PUBLISH);
            // Leave the request of a gap published ahead of its hold deadline to that deadline
            owe = (gap.state[cur_index] == GAP_OPEN);
          end else if (pending && !head_valid) begin
            session_ending_d = 1'b1;
          end
        end

        default: begin
          // Oldest entry for a 17th gap or a session end
          if (cur_ev == EV_TABLE_FULL) table_full_pending_d = 1'b0;
          else session_ending_d = 1'b1;
          if (old_count == '0) begin
            if (cur_ev == EV_SESSION_END) session_switch = 1'b1;
          end else if (gap.state[0] == GAP_PUBLISHED) begin
            push0 = 1'b1;
            push0_cmd = insert_cmd(
              REC_ABANDON,
              (cur_ev == EV_TABLE_FULL) ? CAUSE_TABLE_FULL : CAUSE_SESSION,
              gap.first[0],
              act_count,
              '0
            );
            gap.rm_valid = 1'b1;
            gap.rm_index = '0;
            abandon_set = 1'b1;
          end else if ((cur_ev == EV_TABLE_FULL) && !flight_at_next) begin
            // Free the entry for the 17th gap now, and act once the flight window is empty
            park_set = 1'b1;
            gap.rm_valid = 1'b1;
            gap.rm_index = '0;
          end else if (gap.state[0] != GAP_FILLING) begin
            declare = 1'b1;
            cause   = (cur_ev == EV_TABLE_FULL) ? CAUSE_TABLE_FULL : CAUSE_SESSION;
          end
        end
      endcase
    end

    // Move past the oldest unpublished gap and drain the run behind it
    if (declare) begin
      if (cause != CAUSE_NONE) begin
        push0 = 1'b1;
        push0_cmd = insert_cmd(REC_GAP, cause, gap.first[head_index], act_count, '0);
      end
      if (gap.next_valid[head_index] &&
          (head2_valid ? gap.prev_valid[head2_index] : list_valid)) begin
        push1 = 1'b1;
        push1_cmd =
            drain_command(gap.next[head_index], head2_valid ? gap.prev[head2_index] : list_tail);
      end
      if (publish) begin
        gap.wr_valid = 1'b1;
        gap.wr_index = head_index;
        gap.wr_state = GAP_PUBLISHED;
        gap.wr_first = gap.first[head_index];
        gap.wr_stop = gap.stop[head_index];
        gap.wr_prev_valid = gap.prev_valid[head_index];
        gap.wr_prev = gap.prev[head_index];
        gap.wr_next_valid = gap.next_valid[head_index];
        gap.wr_next = gap.next[head_index];
        gap.wr_owed = owe;
      end else begin
        gap.rm_valid = 1'b1;
        gap.rm_index = head_index;
        if (cause != CAUSE_NONE) abandon_set = 1'b1;
      end
      next_seq_d = head2_valid ? gap.first[head2_index] : top_seq;
      if (!head2_valid) list_valid_d = 1'b0;

      // Step the empty flight window over the declared units
      if (!end_commit) flight_lo_d = push1 ? gap.stop[head_index] : next_seq_d;
    end

    if (lost_set) begin
      abandon_first_d = rep_end;
      abandon_stop_d  = rep_stop;
    end else if (event_commit && (cur_ev == EV_PARKED)) begin
      abandon_first_d = parked_first;
      abandon_stop_d  = parked_stop;
    end else if (abandon_set) begin
      abandon_first_d = gap.first[declare?head_index : cur_index];
      abandon_stop_d  = gap.stop[declare?head_index : cur_index];
    end

    // Close the old session and start the new one
    if (session_switch) begin
      push0 = 1'b1;
      // The record body takes the old session ID from the count and the new one from aux
      push0_cmd = insert_cmd(REC_SESSION, CAUSE_SESSION, new_valid ? new_first : fcfg.first_seq,
                             session, new_session);
      gap.promote = 1'b1;
      // Drain the new session up to its first gap, which becomes the oldest gap
      if (table_count != '0) begin
        if (gap.prev_valid[0]) begin
          push1 = 1'b1;
          push1_cmd = drain_command(new_head, gap.prev[0]);
        end
        next_seq_d   = gap.first[0];
        list_valid_d = 1'b1;
        list_tail_d  = new_tail;
      end else begin
        if (new_list_valid) begin
          push1 = 1'b1;
          push1_cmd = drain_command(new_head, new_tail);
        end
        next_seq_d   = new_valid ? new_next : fcfg.first_seq;
        list_valid_d = 1'b0;
      end
      top_seq_d = new_valid ? new_next : fcfg.first_seq;
      flight_lo_d = new_valid ? new_first : fcfg.first_seq;
      session_ending_d = 1'b0;
      quota_count_d = '0;
      clear_defer = 1'b1;
    end

    // Start a session on the first packet
    if (session_open) begin
      next_seq_d  = start_seq;
      top_seq_d   = start_seq;
      flight_lo_d = start_seq;
    end

    // Source counters keep only the tracker's drop causes
    src_event[CNT_DUPLICATES] = feed_event[CNT_DUPLICATES];
    src_event[CNT_LATE] = feed_event[CNT_LATE];
    src_event[CNT_MALFORMED] = feed_event[CNT_MALFORMED];
  end

endmodule
