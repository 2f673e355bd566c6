// Sequence tracker checker

module pfh_seq_tracker_chk
  import pfh_pkg::*;
#(
    parameter  int unsigned NUM_SRC     = 9,
    parameter  int unsigned QUEUE_DEPTH = 8,
    parameter  int unsigned RCV_LAG     = 12,
    localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic  clk,
    input logic  rst_n,
    input cyc_t  now,
    input feed_t feed_index,

    input logic                     enable,
    input numbering_e               numbering,
    input logic       [QUOTA_W-1:0] quota,

    input logic                   verdict_valid,
    input src_t                   verdict_src,
    // Only the action, the last flag and the indices are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t               verdict_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_SRC-1:0] verdict_room,
    input logic                   pop_valid,
    input src_t                   pop_src,

    input logic cmd_valid,
    input logic cmd_ready,
    input cmd_t cmd_data,
    input logic [QUEUE_CNT_W-1:0] queue_count,

    input logic end_valid,
    input logic end_ready,
    input logic end_blocked,
    input logic lost_set,
    input logic lost_valid,
    input logic abandon_set,
    input logic load_free,

    input logic handle_valid,
    input blk_t handle,
    input logic handle_take,
    input logic handback_valid,
    input blk_t handback_handle,

    input logic [QUOTA_W-1:0] held_blocks,
    input seq_t               next_seq,
    input logic               pointer_back,
    input logic               cmd_push,
    input logic               push0,
    input logic               push1,
    input cmd_t               push0_cmd,
    input cmd_t               push1_cmd,

    input logic declare_due,
    input logic parked_valid,
    input seq_t parked_first,
    input logic given_up_moved,
    input logic store_held,
    input logic commit_stage,
    input logic summary_match,
    input logic hit_match,

    input logic pending,
    input logic newer_any,
    input logic gap_record,
    input logic window_empty,
    input logic flush_active,
    input logic job_start,
    input logic fence_push,

    input logic queue_extend,
    input logic link_other,

    input logic                    packet_start,
    input src_t                    packet_src,
    input logic      [NUM_SRC-1:0] wait_tail,
    input logic      [NUM_SRC-1:0] tail_done,
    input logic      [NUM_SRC-1:0] head_valid,
    input logic      [NUM_SRC-1:0] head_seen,
    input logic      [NUM_SRC-1:0] defer_wait,
    // Only the feeds and the stamps are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_desc_t               head            [NUM_SRC],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_SRC-1:0] next_valid,
    input feed_t                   next_feed       [NUM_SRC],
    input cyc_t                    next_stamp      [NUM_SRC],
    input seq_t                    cut_top,
    input logic                    cut_busy,
    input logic                    window_duplicate,
    input seq_t                    drain_top,
    input logic      [        4:0] stored_count,
    input logic                    stored_add,
    input logic                    stored_remove
);

  // A drain extension takes the store's one link port only in a cycle with no other link
  a_extend_link_free :
  assert property (@(posedge clk) disable iff (!rst_n) queue_extend |-> !link_other);

  // Verdicts go only to a read queue with room
  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> verdict_room[verdict_src]);

  // A pop comes with the final verdict of the same source, and only then
  a_pop_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> verdict_valid && verdict_data.last && (verdict_src == pop_src));

  a_last_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_data.last |-> pop_valid);

  // A dropped packet has one verdict only
  a_drop_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && (verdict_data.action == ACT_DROP) |-> verdict_data.last);

  // An accepted range is never empty
  a_range_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && (verdict_data.action != ACT_DROP) && (numbering == NUMBER_PER_MESSAGE) |->
      (verdict_data.desc.last_idx >= verdict_data.desc.first_idx));

  // Commands wait for ready and do not change meanwhile
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));

  // The queue lays an insert's record over the packet fields, so a pushed command fills only
  // the fields of its own kind
  function automatic logic mixed(cmd_t c);
    if (c.kind == CMD_INSERT) begin
      return (c.count != '0) || (c.first_idx != '0) || (c.last_idx != '0) || (c.seq != '0) ||
          (c.ingress_time != '0) || (c.head != '0) || (c.tail != '0);
    end
    return (c.ins != '0);
  endfunction

  a_push_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !(push0 && mixed(
      push0_cmd
  )) && !(push1 && mixed(
      push1_cmd
  )));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_CNT_W'(QUEUE_DEPTH));

  // An end report is taken at the first free slot while the queue has an entry left, because the
  // framer and the drain behind it wait for the report. Only an out-of-order short end behind
  // the abandoned-gap record of the last one waits.
  a_end_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_blocked && load_free && (queue_count < QUEUE_CNT_W'(QUEUE_DEPTH)) |->
      end_ready);

  // Units given up at a full table are recorded before the next give-up starts
  a_lost_once :
  assert property (@(posedge clk) disable iff (!rst_n) lost_set |-> !lost_valid);

  // The record takes its range from the newest abandoned range, so none is added meanwhile
  a_lost_range_kept :
  assert property (@(posedge clk) disable iff (!rst_n) lost_valid |-> !abandon_set);

  // The preallocated handle is taken only when offered
  a_handle_offered :
  assert property (@(posedge clk) disable iff (!rst_n) handle_take |-> handle_valid);

  // A packet handed back is never the one offered for the next store
  a_handback_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      handback_valid && handle_valid |-> (handback_handle != handle));

  // Held blocks stay within the quota of an enabled feed
  a_quota :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> (held_blocks <= quota));

  // The pointer only moves forward, except on a give-back or a session start
  a_pointer_forward :
  assert property (@(posedge clk) disable iff (!rst_n) enable && $past(
      enable
  ) && (next_seq != $past(
      next_seq
  )) && !$past(
      pointer_back
  ) |-> seq_before(
      $past(next_seq), next_seq
  ));

  // The pointer passes units only together with the command that emits, drains or declares them,
  // so no unit below it is left without a record
  a_pointer_covered :
  assert property (@(posedge clk) disable iff (!rst_n) enable && $past(
      enable
  ) && (next_seq != $past(
      next_seq
  )) && !$past(
      pointer_back
  ) |-> $past(
      cmd_push
  ));

  // Gap entries of a new session exist only while its change is pending
  a_newer_pending :
  assert property (@(posedge clk) disable iff (!rst_n) enable && newer_any |-> pending);

  // A gap record is issued only with no emitted unit in flight, so no give-back can reach it
  a_record_window :
  assert property (@(posedge clk) disable iff (!rst_n) gap_record |-> window_empty);

  // A due declaration acts within 64 cycles once no emitted unit is in flight, so new decisions
  // never keep it waiting
  localparam int unsigned DECLARE_BOUND = 64;
  logic [6:0] declare_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !declare_due || !window_empty) declare_wait <= '0;
    else if (declare_wait != 7'(DECLARE_BOUND)) declare_wait <= declare_wait + 1'b1;
  end

  a_declare_bound :
  assert property (@(posedge clk) disable iff (!rst_n) declare_wait < 7'(DECLARE_BOUND));

  // A parked gap stays at the pointer until its record is queued, so no decision passes it
  a_parked_at_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && parked_valid |-> (next_seq == parked_first));

  // No packet fills, splits or closes a gap that a due declaration gives up
  a_given_up_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !given_up_moved);

  // A store that is not in order goes on while a declaration is due, unless the abandoned-gap
  // record of a published gap waits behind that declaration
  a_store_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) !store_held);

  // The commit stage reads the table summary and the gap hits taken in the compare cycle, which
  // holds only while nothing but the commit writes the gap table
  a_commit_summary :
  assert property (@(posedge clk) disable iff (!rst_n) commit_stage |-> summary_match && hit_match);

  // No decision or gap event starts while held runs of a disabled feed are being queued
  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush_active |-> !job_start);

  // An end report taken during the flush pushes nothing but a fence
  a_flush_fence_only :
  assert property (@(posedge clk) disable iff (!rst_n) flush_active && cmd_push |-> fence_push);

  // Find a packet waiting for its tail whose header completed before the taken one
  logic overtakes;

  always_comb begin
    cyc_t age;
    overtakes = 1'b0;
    for (int t = 0; t < NUM_SRC; t++) begin
      age = head[t].stamp - head[packet_src].stamp;
      if ((src_t'(t) != packet_src) && wait_tail[t] && !tail_done[t] &&
          (age[CYC_W-1] || ((age == '0) && (src_t'(t) < packet_src)))) begin
        overtakes = 1'b1;
      end
    end
  end

  // A packet waiting for its tail to be stored keeps its place in header order
  a_tail_wait_order :
  assert property (@(posedge clk) disable iff (!rst_n) packet_start |-> !overtakes);

  // Find an older head of the feed on another source that could be decided. In the cycle a pop
  // reaches the decoder, the popped source still shows the decided packet, so the packet behind
  // it is taken instead. A head in its first shown cycle counts too, because line heads share
  // one fixed lag and a recovered head waits longer. A source with a full verdict queue is left
  // out.
  logic overtakes_head;

  always_comb begin
    cyc_t age;
    cyc_t stamp;
    logic shown;
    overtakes_head = 1'b0;
    for (int t = 0; t < NUM_SRC; t++) begin
      if (pop_valid && (pop_src == src_t'(t))) begin
        shown = next_valid[t] && (next_feed[t] == feed_index);
        stamp = next_stamp[t];
      end else begin
        shown = head_valid[t] && (head[t].feed == feed_index);
        stamp = head[t].stamp;
      end
      age = stamp - head[packet_src].stamp;
      if ((src_t'(t) != packet_src) && shown && !defer_wait[t] && verdict_room[t] &&
          (age[CYC_W-1] || ((age == '0) && (src_t'(t) < packet_src)))) begin
        overtakes_head = 1'b1;
      end
    end
  end

  // Find a line head of the feed shown later than the recovered head's lag after its stamp. A
  // recovered head that waits out the lag would then miss an older line header.
  logic line_late;

  always_comb begin
    cyc_t lag;
    line_late = 1'b0;
    for (int t = 0; t < NUM_SRC - 1; t++) begin
      lag = now - head[t].stamp;
      if (head_valid[t] && !head_seen[t] && (head[t].feed == feed_index) &&
          (lag > cyc_t'(RCV_LAG))) begin
        line_late = 1'b1;
      end
    end
  end

  a_line_lag :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> !line_late);

  // Packets of a feed are decided in header order across sources
  a_header_order :
  assert property (@(posedge clk) disable iff (!rst_n) packet_start |-> !overtakes_head);

  // The newest in-order cut-through packet ends inside the emitted range
  a_cut_top_emitted :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> !seq_before(next_seq, cut_top));

  // The newest in-order drain ends inside the emitted range
  a_drain_top_emitted :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> !seq_before(next_seq, drain_top));

  // Stored out-of-order fills are counted off only by their own ends, and the count never wraps
  a_stored_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable |-> !(stored_add && (stored_count == '1)) && !(stored_remove && (stored_count == '0)));

  // A copy overlapping emitted units in flight is dropped only while no in-order cut-through
  // packet is in flight that could still give units back
  a_duplicate_drained_only :
  assert property (@(posedge clk) disable iff (!rst_n) window_duplicate |-> !cut_busy);

endmodule

bind pfh_seq_tracker pfh_seq_tracker_chk #(
    .NUM_SRC    (NUM_SRC),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .RCV_LAG    (RCV_LAG)
) u_pfh_seq_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .now(cycle),
    .feed_index(feed_index),
    .enable(fcfg.enable),
    .numbering(fcfg.numbering),
    .quota(quota),
    .verdict_valid(feed_verdict.valid),
    .verdict_src(feed_verdict.src),
    .verdict_data(feed_verdict.verdict),
    .verdict_room(verdict.room),
    .pop_valid(desc_pop.valid),
    .pop_src(desc_pop.src),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_data(cmd.cmd),
    .queue_count(queue_count),
    .end_valid(end_rep.valid),
    .end_ready(end_rep.ready),
    .end_blocked(end_blocked),
    .lost_set(lost_set),
    .lost_valid(lost_valid),
    .abandon_set(abandon_set),
    .load_free((stage == STAGE_LOAD) && !flush_capture),
    .handle_valid(store.handle_valid),
    .handle(store.handle),
    .handle_take(store.handle_take),
    .handback_valid(store.handback_valid),
    .handback_handle(store.handback_handle),
    .held_blocks(held_blocks),
    .next_seq(next_seq),
    .pointer_back(session_open || session_switch || (event_commit && (cur_ev == EV_GIVE_BACK))),
    .cmd_push(push0 || push1),
    .push0(push0),
    .push1(push1),
    .push0_cmd(push0_cmd),
    .push1_cmd(push1_cmd),
    .pending(pending),
    .newer_any(|gap.newer),
    .gap_record     (event_commit && push0 && (push0_cmd.kind == CMD_INSERT) &&
                     (push0_cmd.ins.kind == REC_GAP)),
    .window_empty(window_empty),
    .declare_due(declare_due),
    .parked_valid(parked_valid),
    .parked_first(parked_first),
    .given_up_moved(packet_commit &&
                    ((gap.rm_valid && give_up_q[gap.rm_index]) ||
                     (gap.wr_valid && give_up_q[gap.wr_index] &&
                      ((gap.wr_first != gap.first[gap.wr_index]) ||
                       (gap.wr_stop != gap.stop[gap.wr_index]) ||
                       (gap.wr_state != gap.state[gap.wr_index]))))),
    .store_held(packet_commit && commit_declare_due && verdict.room[cur_pos] &&
                store.handle_valid && !in_flight && !publish_hit &&
                !(abandon_wait_q && same_session) && !(need_insert && commit_summary.table_full) &&
                ((outcome == OUT_NONE) || (outcome == OUT_DEFER)) &&
                ((hit_any && (run == RUN_FILL)) || (run == RUN_APPEND) || (run == RUN_NEW_GAP) ||
                 (run == RUN_NEW_SESSION) || (run == RUN_NEW_AHEAD))),
    .commit_stage(stage == STAGE_COMMIT),
    .summary_match(commit_summary == live_summary),
    .hit_match(gap.clear || ({hit_any, hit_index, hit_more} == {hit_any_d, hit_index_d, hit_more_d})),
    .flush_active(flush_active),
    .job_start(start_packet || start_event || start_lost),
    .fence_push(push0 && !push1 && (push0_cmd.kind == CMD_FENCE)),
    .queue_extend(queue_extend),
    .link_other(link0_valid || link1_pending),
    .packet_start(start_packet),
    .packet_src(sel_src),
    .wait_tail(u_order.wait_tail),
    .tail_done(desc.tail_done),
    .head_valid(desc.head_valid),
    .head_seen(u_order.head_seen),
    .defer_wait(u_order.defer_wait),
    .head(desc.head),
    .next_valid(desc.next_valid),
    .next_feed(desc.next_feed),
    .next_stamp(desc.next_stamp),
    .cut_top(cut_top),
    .cut_busy(cut_busy),
    .window_duplicate(packet_commit && same_session && window_hit && (outcome == OUT_DROP) &&
                      (drop_kind == DROP_DUPLICATE)),
    .drain_top(drain_top),
    .stored_count(stored_out_of_order),
    .stored_add(stored_published_add),
    .stored_remove(stored_published_end)
);
