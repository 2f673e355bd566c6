// Tracker packet commit

module pfh_seq_packet
  import pfh_pkg::*;
  import pfh_seq_pkg::*;
(
    pfh_gap_if.tracker gap,

    input logic packet_commit,
    input outcome_e outcome,
    input run_e run,
    input drop_e drop_kind,
    // Only some fields of the packet and the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_desc_t cur,
    input feed_cfg_t fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [QUOTA_W-1:0] cur_blocks,
    input logic cur_first_decision,
    input src_t cur_src,
    input logic cur_room,
    input logic fill_start,
    input logic fill_stop,
    input logic [3:0] head2_index,
    input logic head2_valid,
    input logic [3:0] head_index,
    input logic head_valid,
    input logic [3:0] hit_index,
    input logic [3:0] last_index,
    input logic last_open,
    input logic [3:0] old_count,
    input blk_t list_tail,
    input logic list_valid,
    input logic need_insert,
    input logic new_list_valid,
    input seq_t new_next,
    input logic new_session_hit,
    input blk_t new_tail,
    input seq_t next_seq,
    input logic over_high_water,
    input logic [4:0] quota_count,
    input logic [4:0] open_count,
    input seq_t run_first,
    input idx_t run_first_idx,
    input flags_t run_flags,
    input idx_t run_last_idx,
    input logic run_more,
    input seq_t run_seq,
    input seq_t run_stop,
    input logic session_ending,
    input logic session_valid,
    input blk_t store_handle,
    input logic table_full,
    input logic table_full_pending,
    input seq_t top_seq,

    output seq_t next_seq_d,
    output seq_t top_seq_d,
    output logic list_valid_d,
    output blk_t list_tail_d,
    output logic [4:0] quota_count_d,
    output logic table_full_pending_d,
    output logic session_ending_d,
    output logic session_open,
    output logic session_start,
    output logic new_open,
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
    output cnt_evt_t feed_event,
    output logic push0,
    output cmd_t push0_cmd
);

  // Count a quota declaration at every store past the high-water mark while a gap is left for it
  // to name, counting the gap that the store itself opens or closes
  logic [4:0] open_after;
  logic quota_room;
  logic quota_store_room;

  always_comb begin
    open_after = open_count;
    if (!new_session_hit && need_insert && (run != RUN_PUBLISHED)) open_after = open_count + 1'b1;
    if (!new_session_hit && (run == RUN_FILL) && fill_start && fill_stop) begin
      open_after = open_count - 1'b1;
    end
    quota_room = (quota_count == '0) || (open_count > quota_count);
    quota_store_room = (quota_count == '0) || (open_after > quota_count);
  end

  always_comb begin
    logic [3:0] k;

    next_seq_d = next_seq;
    top_seq_d = top_seq;
    list_valid_d = list_valid;
    list_tail_d = list_tail;
    quota_count_d = quota_count;
    table_full_pending_d = table_full_pending;
    session_ending_d = session_ending;
    session_open = 1'b0;
    session_start = 1'b0;
    new_open = 1'b0;
    new_append = 1'b0;
    new_head_set = 1'b0;
    new_next_d = new_next;

    pop = 1'b0;
    verdict_push = 1'b0;
    verdict_d = '0;
    take_handle = 1'b0;
    link0_valid = 1'b0;
    link0_from = '0;
    link0_to = '0;
    link1_valid = 1'b0;
    link1_from = '0;
    link1_to = '0;
    set_defer = 1'b0;
    set_wait = 1'b0;
    set_cont = 1'b0;
    feed_event = '0;

    push0 = 1'b0;
    push0_cmd = '0;

    gap.wr_valid = 1'b0;
    gap.wr_index = '0;
    gap.wr_state = '0;
    gap.wr_first = '0;
    gap.wr_stop = '0;
    gap.wr_prev_valid = 1'b0;
    gap.wr_prev = '0;
    gap.wr_next_valid = 1'b0;
    gap.wr_next = '0;
    gap.wr_owed = 1'b0;
    gap.nprev_valid = 1'b0;
    gap.pnext_valid = 1'b0;
    gap.pnext_index = '0;
    gap.pnext = '0;
    gap.nprev_index = '0;
    gap.nprev = '0;
    gap.ins_valid = 1'b0;
    gap.ins_index = '0;
    gap.ins_copy = 1'b0;
    gap.ins_state = '0;
    gap.ins_first = '0;
    gap.ins_stop = '0;
    gap.ins_prev_valid = 1'b0;
    gap.ins_prev = '0;
    gap.ins_next_valid = 1'b0;
    gap.ins_next = '0;
    gap.ins_newer = 1'b0;
    gap.ins_owed = 1'b0;
    gap.rm_valid = 1'b0;
    gap.rm_index = '0;

    k = hit_index;

    // Packet decision
    if (packet_commit) begin
      unique case (outcome)
        OUT_DROP: begin
          pop = 1'b1;
          verdict_push = 1'b1;
          verdict_d.action = ACT_DROP;
          verdict_d.last = 1'b1;
          if (fcfg.enable) feed_event[CNT_PACKETS] = 1'b1;
          unique case (drop_kind)
            DROP_DUPLICATE: feed_event[CNT_DUPLICATES] = cur_first_decision;
            DROP_LATE: feed_event[CNT_LATE] = cur_first_decision;
            DROP_NO_ROOM: feed_event[CNT_DROPPED] = 1'b1;
            DROP_MALFORMED: feed_event[CNT_MALFORMED] = 1'b1;
            default: ;
          endcase
          if ((drop_kind == DROP_NO_ROOM) && over_high_water) begin
            if (head_valid) begin
              if (quota_room) quota_count_d = quota_count + 1'b1;
            end else if (new_session_hit && (quota_count == '0)) begin
              session_ending_d = 1'b1;
            end
          end
        end

        OUT_DEFER: set_defer = 1'b1;

        OUT_WAIT: set_wait = 1'b1;

        // Open the new session's first unit with the change, because an old session with nothing
        // missing can end before the packet is decided again. The tracker applies new_open after
        // session_start.
        OUT_STATE: begin
          if (!session_valid) begin
            session_open = 1'b1;
          end else begin
            session_start = 1'b1;
            new_open = 1'b1;
          end
        end

        OUT_EMIT, OUT_STORE: begin
          verdict_push = 1'b1;
          verdict_d.last = !run_more;
          verdict_d.desc.seq = run_seq;
          verdict_d.desc.ingress_time = cur.ingress_time;
          verdict_d.desc.first_idx = run_first_idx;
          verdict_d.desc.last_idx = run_last_idx;
          verdict_d.desc.pay_len = cur.pay_len;
          verdict_d.desc.count = cur.count;
          verdict_d.desc.src = cur_src;
          verdict_d.desc.flags = run_flags;
          if (run_more) set_cont = 1'b1;
          else pop = 1'b1;
          if (!run_more) feed_event[CNT_PACKETS] = 1'b1;
          if (cur.recovery && cur_first_decision) feed_event[CNT_RECOVERED] = 1'b1;

          if (outcome == OUT_EMIT) begin
            verdict_d.action = ACT_FEED;
            push0 = 1'b1;
            push0_cmd.kind = CMD_EMIT;
            push0_cmd.src = cur_src;
            push0_cmd.first_idx = run_first_idx;
            push0_cmd.last_idx = run_last_idx;
            push0_cmd.seq = run_seq;
            push0_cmd.count = cur.count;
            push0_cmd.ingress_time = cur.ingress_time;
            push0_cmd.flags = run_flags;
          end else begin
            verdict_d.action = ACT_STORE;
            verdict_d.handle = store_handle;
            verdict_d.blocks = cur_blocks;
            take_handle = 1'b1;
            // A stored fill that closes the last unpublished gap leaves nothing to declare
            if (over_high_water) begin
              if (head_valid && !((run == RUN_HEAD_FILL) && fill_stop && !head2_valid)) begin
                if (quota_store_room) quota_count_d = quota_count + 1'b1;
              end else if (new_session_hit && (quota_count == '0)) begin
                session_ending_d = 1'b1;
              end
            end
          end

          unique case (run)
            RUN_DIRECT: begin
              next_seq_d = run_stop;
              top_seq_d  = run_stop;
            end

            RUN_HEAD_FILL: begin
              next_seq_d = run_stop;
              gap.wr_valid = 1'b1;
              gap.wr_index = k;
              gap.wr_state = fill_stop ? GAP_FILLING : gap.state[k];
              gap.wr_first = fill_stop ? gap.first[k] : run_stop;
              gap.wr_stop = gap.stop[k];
              gap.wr_prev_valid = gap.prev_valid[k];
              gap.wr_prev = gap.prev[k];
              gap.wr_next_valid = gap.next_valid[k];
              gap.wr_next = gap.next[k];

              // Drain a stored fill in its place. A fill that reaches the end of the gap closes it
              // at once, and the held run behind the gap drains right behind the fill.
              if (outcome == OUT_STORE) begin
                push0 = 1'b1;
                push0_cmd = drain_command(store_handle, store_handle);
                if (fill_stop) begin
                  gap.wr_valid = 1'b0;
                  gap.rm_valid = 1'b1;
                  gap.rm_index = k;
                  next_seq_d   = head2_valid ? gap.first[head2_index] : top_seq;
                  if (!head2_valid) list_valid_d = 1'b0;
                  if (gap.next_valid[k] && (head2_valid ? gap.prev_valid[head2_index] : list_valid))
                  begin
                    link1_valid = 1'b1;
                    link1_from = store_handle;
                    link1_to = gap.next[k];
                    push0_cmd.tail = head2_valid ? gap.prev[head2_index] : list_tail;
                  end
                end
              end
            end

            RUN_PUBLISHED, RUN_FILL: begin
              // Drain a stored fill of a published gap on its own, marked so that no in-order
              // store is appended to it. An out-of-order short end is then reported only after
              // its command has left the queues, as for an out-of-order emit.
              if ((run == RUN_PUBLISHED) && (outcome == OUT_STORE)) begin
                push0 = 1'b1;
                push0_cmd = drain_command(store_handle, store_handle);
                push0_cmd.flags = run_flags;
              end
              // Link the new packet at the gap position
              if (run == RUN_FILL) begin
                // Without a packet behind the gap the new one closes the run
                if (!gap.next_valid[k] && (k == last_index)) begin
                  list_valid_d = 1'b1;
                  list_tail_d  = store_handle;
                end
                // The first pending-session packet behind the boundary becomes the list head
                if (gap.newer[k] && !gap.prev_valid[k] && fill_start) new_head_set = 1'b1;
                if (!gap.prev_valid[k] && (k != '0) && fill_start &&
                    (gap.newer[k-1'b1] == gap.newer[k])) begin
                  gap.pnext_valid = 1'b1;
                  gap.pnext_index = k - 1'b1;
                  gap.pnext = store_handle;
                end
                if (!gap.next_valid[k] && (k != last_index) && fill_stop) begin
                  gap.nprev_valid = 1'b1;
                  gap.nprev_index = k + 1'b1;
                  gap.nprev = store_handle;
                end
                link0_valid = gap.prev_valid[k] && !(head_valid && (k == head_index));
                link0_from = gap.prev[k];
                link0_to = store_handle;
                link1_valid = gap.next_valid[k];
                link1_from = store_handle;
                link1_to = gap.next[k];
              end
              if (fill_start && fill_stop) begin
                gap.rm_valid = 1'b1;
                gap.rm_index = k;
              end else begin
                gap.wr_valid = 1'b1;
                gap.wr_index = k;
                gap.wr_state = gap.state[k];
                gap.wr_first = fill_start ? run_stop : gap.first[k];
                gap.wr_stop = fill_start ? gap.stop[k] : run_first;
                gap.wr_prev_valid = gap.prev_valid[k];
                gap.wr_prev = gap.prev[k];
                gap.wr_next_valid = gap.next_valid[k];
                gap.wr_next = gap.next[k];
                if (run == RUN_FILL) begin
                  if (fill_start) begin
                    gap.wr_prev_valid = 1'b1;
                    gap.wr_prev = store_handle;
                  end else begin
                    gap.wr_next_valid = 1'b1;
                    gap.wr_next = store_handle;
                  end
                end
                if (!fill_start && !fill_stop) begin
                  gap.ins_valid = 1'b1;
                  gap.ins_index = k + 1'b1;
                  gap.ins_copy = 1'b1;
                  gap.ins_newer = gap.newer[k];
                  gap.ins_state = gap.state[k];
                  gap.ins_first = run_stop;
                  gap.ins_stop = gap.stop[k];
                  gap.ins_prev_valid = (run == RUN_FILL);
                  gap.ins_prev = store_handle;
                  gap.ins_next_valid = gap.next_valid[k];
                  gap.ins_next = gap.next[k];
                end
              end
            end

            RUN_NEW_GAP, RUN_APPEND: begin
              link0_valid = list_valid;
              link0_from = list_tail;
              link0_to = store_handle;
              list_valid_d = 1'b1;
              list_tail_d = store_handle;
              top_seq_d = run_stop;
              // A gap left by a give-back has nothing behind it yet
              if (last_open) begin
                link0_valid = 1'b0;
                if (run == RUN_APPEND) begin
                  gap.wr_valid = 1'b1;
                  gap.wr_index = last_index;
                  gap.wr_state = gap.state[last_index];
                  gap.wr_first = gap.first[last_index];
                  gap.wr_stop = gap.stop[last_index];
                  gap.wr_prev_valid = gap.prev_valid[last_index];
                  gap.wr_prev = gap.prev[last_index];
                  gap.wr_next_valid = 1'b1;
                  gap.wr_next = store_handle;
                end
              end
              if (run == RUN_NEW_GAP) begin
                gap.ins_valid = 1'b1;
                gap.ins_index = old_count[3:0];
                gap.ins_state = GAP_OPEN;
                gap.ins_first = top_seq;
                gap.ins_stop = run_first;
                gap.ins_prev_valid = list_valid && !last_open;
                gap.ins_prev = list_tail;
                gap.ins_next_valid = 1'b1;
                gap.ins_next = store_handle;
              end
            end

            RUN_IN_ORDER: begin
              push0 = 1'b1;
              push0_cmd = drain_command(store_handle, store_handle);
              next_seq_d = run_stop;
              top_seq_d = run_stop;
            end

            default: begin
              new_append = 1'b1;
              new_next_d = run_stop;
              link0_valid = new_list_valid;
              link0_from = new_tail;
              link0_to = store_handle;
              // Open a gap of the pending session in front of a packet ahead of its pointer
              if (run == RUN_NEW_AHEAD) begin
                gap.ins_valid = 1'b1;
                gap.ins_index = gap.count[3:0];
                gap.ins_newer = 1'b1;
                gap.ins_state = GAP_OPEN;
                gap.ins_first = new_next;
                gap.ins_stop = run_first;
                gap.ins_prev_valid = new_list_valid;
                gap.ins_prev = new_tail;
                gap.ins_next_valid = 1'b1;
                gap.ins_next = store_handle;
              end
            end
          endcase
        end

        default: begin
          if (need_insert && table_full && cur_room) table_full_pending_d = 1'b1;
        end
      endcase
    end
  end

endmodule
