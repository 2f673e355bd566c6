// Tracker packet classification

module pfh_seq_decide
  import pfh_pkg::*;
  import pfh_seq_pkg::*;
(
    input logic [1:0] gap_state[GAPS_PER_FEED],
    input seq_t gap_first[GAPS_PER_FEED],
    input seq_t gap_stop[GAPS_PER_FEED],

    input logic hit_any,
    input logic [3:0] hit_index,
    input logic hit_more,
    input logic [GAPS_PER_FEED-1:0] b_lt_g1,
    // Only some fields of the packet and the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_desc_t cur,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_t cur_a,
    input seq_t cur_b,
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_t cur_ext,
    input feed_cfg_t fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fits,
    input logic [GAPS_PER_FEED-1:0] g0_lt_a,
    input logic [3:0] head_index,
    input logic head_valid,
    input logic [QUOTA_W-1:0] held_blocks,
    input logic in_abandoned,
    input logic in_flight,
    input logic drain_busy,
    input logic new_useful,
    input logic new_gap,
    input logic new_clip,
    input seq_t new_first,
    input seq_t new_next,
    input logic new_session_hit,
    input logic new_valid,
    input logic pending,
    input logic prev_session_hit,
    input logic same_session,
    input logic session_valid,
    input logic table_full,
    input logic top_useful,
    input logic top_gap,
    input logic top_clip,
    input seq_t top_seq,
    input seq_t half_base,
    input logic cur_room,
    input logic cur_tail_done,
    input logic cur_frame_error,
    input logic handle_valid,
    input logic hold_back,
    input logic publish_hit,
    input logic closing,
    input logic abandon_wait,

    output logic fill_start,
    output logic fill_stop,
    output seq_t run_first,
    output seq_t run_stop,
    output logic run_more,
    output outcome_e outcome,
    output run_e run,
    output drop_e drop_kind,
    output logic need_insert,
    output idx_t run_first_idx,
    output idx_t run_last_idx,
    output seq_t run_seq,
    output flags_t run_flags
);

  logic per_packet;
  seq_t half_point;
  seq_t new_half_point;

  // Units 2^63 past the base point precede it
  assign half_point = {~half_base[63], half_base[62:0]};
  assign new_half_point = {~new_first[63], new_first[62:0]};

  // Run of the packet inside the gap table or past the highest seen unit

  always_comb begin
    fill_start = !g0_lt_a[hit_index];
    fill_stop  = !b_lt_g1[hit_index];
    if (hit_any) begin
      run_first = fill_start ? gap_first[hit_index] : cur_a;
      run_stop  = fill_stop ? gap_stop[hit_index] : cur_b;
      run_more  = hit_more || (same_session ? top_useful : new_useful);
    end else if (!same_session) begin
      run_first = new_gap ? cur_a : new_next;
      run_stop  = new_clip ? new_half_point : cur_b;
      run_more  = 1'b0;
    end else begin
      run_first = top_gap ? cur_a : top_seq;
      run_stop  = top_clip ? half_point : cur_b;
      run_more  = 1'b0;
    end
  end

  // Packet outcome

  assign per_packet = (fcfg.numbering == NUMBER_PER_PACKET);

  always_comb begin
    outcome = OUT_NONE;
    run = RUN_FILL;
    drop_kind = DROP_QUIET;
    need_insert = 1'b0;

    if (!cur_room) begin
      outcome = OUT_NONE;
    end else if (!fcfg.enable) begin
      outcome = OUT_DROP;
    end else if (cur.malformed) begin
      outcome   = OUT_DROP;
      drop_kind = DROP_MALFORMED;
    end else if (!per_packet && (cur.count == '0)) begin
      outcome = OUT_DROP;
    end else if (!session_valid) begin
      outcome = OUT_STATE;
    end else if (!same_session) begin
      if (new_session_hit) begin
        if (!new_valid) begin
          outcome = OUT_STATE;
        end else if (hit_any) begin
          outcome     = OUT_STORE;
          run         = RUN_FILL;
          need_insert = !fill_start && !fill_stop;
        end else if (!new_useful) begin
          outcome   = OUT_DROP;
          drop_kind = DROP_DUPLICATE;
        end else if (new_gap) begin
          outcome     = OUT_STORE;
          run         = RUN_NEW_AHEAD;
          need_insert = 1'b1;
        end else begin
          outcome = OUT_STORE;
          run     = RUN_NEW_SESSION;
        end
      end else if (!pending && !prev_session_hit) begin
        outcome = OUT_STATE;
      end else begin
        outcome   = OUT_DROP;
        drop_kind = DROP_LATE;
      end
    end else if (closing) begin
      // Drop the old session as closed while its end is due
      outcome   = OUT_DROP;
      drop_kind = DROP_LATE;
    end else if (in_flight) begin
      outcome = OUT_DEFER;
    end else if (hit_any) begin
      // Store a fill that would otherwise wait behind a drain, as an in-order packet is stored.
      // Behind the drain it would hold its line FIFO space until the drain ended. A fill that
      // does not fit is still emitted, so that no fill is dropped for want of room.
      if (gap_state[hit_index] == GAP_PUBLISHED) begin
        outcome     = (drain_busy && fits) ? OUT_STORE : OUT_EMIT;
        run         = RUN_PUBLISHED;
        need_insert = !fill_start && !fill_stop;
      end else if (head_valid && (hit_index == head_index) && fill_start) begin
        outcome = (drain_busy && fits && (cur_tail_done || (held_blocks >= fcfg.drain_threshold))) ?
            OUT_STORE : OUT_EMIT;
        run = RUN_HEAD_FILL;
      end else begin
        outcome     = OUT_STORE;
        run         = RUN_FILL;
        need_insert = !fill_start && !fill_stop;
      end
    end else if (top_useful) begin
      if (!head_valid && !top_gap) begin
        // Store a packet that has fully arrived while a drain is under way. Behind the drain it
        // would hold its line FIFO for the whole drain, while the store writer empties it at once.
        if ((held_blocks == '0) ||
            ((held_blocks < fcfg.drain_threshold) && (!cur_tail_done || !fits))) begin
          outcome = OUT_EMIT;
          run     = RUN_DIRECT;
        end else begin
          outcome = OUT_STORE;
          run     = RUN_IN_ORDER;
        end
      end else if (top_gap) begin
        outcome     = OUT_STORE;
        run         = RUN_NEW_GAP;
        need_insert = 1'b1;
      end else begin
        outcome = OUT_STORE;
        run     = RUN_APPEND;
      end
    end else begin
      outcome   = OUT_DROP;
      drop_kind = in_abandoned ? DROP_LATE : DROP_DUPLICATE;
    end

    // Gate a store or an out-of-order emit on its tail and its frame
    if ((outcome == OUT_STORE) || ((outcome == OUT_EMIT) && (run == RUN_PUBLISHED))) begin
      if (!cur_tail_done) begin
        outcome = OUT_WAIT;
      end else if (cur_frame_error) begin
        outcome = OUT_DROP;
      end
    end

    // Hold stores behind a waiting abandoned-gap record. As if the due declarations had acted, the
    // store would follow that record, but the drain of a waiting declaration would carry it ahead.
    if (abandon_wait && same_session && (outcome == OUT_STORE)) outcome = OUT_NONE;

    // Gate a store on its room
    if (outcome == OUT_STORE) begin
      if (!fits) begin
        outcome   = OUT_DROP;
        drop_kind = DROP_NO_ROOM;
      end else if (!handle_valid) begin
        // The quotas fit the store, so a missing handle is only the store refilling its offer
        outcome = OUT_NONE;
      end
    end

    // Free a table entry first for a 17th gap
    if (((outcome == OUT_STORE) || (outcome == OUT_EMIT)) && need_insert && table_full) begin
      outcome = OUT_NONE;
    end

    // Keep records behind a due declaration. A fill that would be placed ahead of its record, or
    // that fills a gap it publishes, waits in header order, as does an in-order emit or store that
    // would lengthen the flight window. Only stores of other gaps and beyond the highest unit go on.
    if (hold_back && ((outcome == OUT_EMIT) || (outcome == OUT_STORE)) &&
        (publish_hit || (run == RUN_PUBLISHED) || (run == RUN_HEAD_FILL) || (run == RUN_DIRECT) ||
         (run == RUN_IN_ORDER))) begin
      outcome = OUT_NONE;
    end
  end

  // Message indices of the run

  always_comb begin
    if (per_packet) begin
      run_first_idx = '0;
      run_last_idx  = idx_t'(cur.count) - 1'b1;
      run_seq       = cur_ext;
    end else begin
      run_first_idx = idx_t'(run_first[IDX_W-1:0] - cur_ext[IDX_W-1:0]);
      run_last_idx  = idx_t'(run_stop[IDX_W-1:0] - cur_ext[IDX_W-1:0] - 1'b1);
      run_seq       = run_first;
    end
  end

  always_comb begin
    run_flags = '0;
    run_flags[FLAG_RECOVERED] = cur.recovery;
    run_flags[FLAG_OUT_OF_ORDER] = (run == RUN_PUBLISHED);
  end

endmodule
