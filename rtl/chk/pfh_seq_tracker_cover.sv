// Sequence tracker cover points

module pfh_seq_tracker_cover
  import pfh_pkg::*;
  import pfh_seq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    packet_commit,
    input numbering_e              numbering,
    input outcome_e                outcome,
    input run_e                    run,
    input logic                    fill_stop,
    input idx_t                    run_first_idx,
    input logic                    new_valid,
    input logic                    list_valid,
    input logic                    enable,
    input logic       [SEQ_W-1:28] pointer_top,
    input logic       [SEQ_W-1:28] pointer_top_next,
    input logic                    lost_set,
    input drop_e                   drop_kind,
    input logic                    given_up,
    input logic                    declare_due,
    input logic                    window_empty
);

  // Emit a packet from a later message than its first
  c_trimmed_packet :
  cover property (@(posedge clk) rst_n && packet_commit && (numbering == NUMBER_PER_MESSAGE) &&
      (outcome == OUT_EMIT) && (run_first_idx != '0));

  // See a new session while the old one still holds packets
  c_session_change_held :
  cover property (@(posedge clk) rst_n && new_valid && list_valid);

  // Advance the pointer across a multiple of 2^32
  c_wrap_32 :
  cover property (@(posedge clk) rst_n && enable &&
      (pointer_top_next[SEQ_W-1:32] != pointer_top[SEQ_W-1:32]) &&
      (pointer_top[31:28] == 4'hF) && (pointer_top_next[31:28] == 4'h0));

  // Store a fill of the oldest gap behind a drain and close the gap with it
  c_stored_fill_closes :
  cover property (@(posedge clk) rst_n && packet_commit && (outcome == OUT_STORE) &&
      (run == RUN_HEAD_FILL) && fill_stop);

  // Store a fill of a published gap behind a drain
  c_stored_published_fill :
  cover property (@(posedge clk) rst_n && packet_commit && (outcome == OUT_STORE) &&
      (run == RUN_PUBLISHED));

  // Give up an out-of-order emit's units at a full gap table
  c_table_full_give_up :
  cover property (@(posedge clk) rst_n && lost_set);

  // Drop a copy as late for units that a due declaration gives up
  c_given_up_late :
  cover property (@(posedge clk) rst_n && packet_commit && (outcome == OUT_DROP) &&
      (drop_kind == DROP_LATE) && given_up);

  // Store a packet while a declaration waits for a drain
  c_store_while_due :
  cover property (@(posedge clk) rst_n && packet_commit && (outcome == OUT_STORE) && declare_due &&
      !window_empty);

endmodule

bind pfh_seq_tracker pfh_seq_tracker_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .packet_commit   (packet_commit),
    .numbering       (fcfg.numbering),
    .outcome         (outcome),
    .run             (run),
    .fill_stop       (fill_stop),
    .run_first_idx   (run_first_idx),
    .new_valid       (new_valid),
    .list_valid      (list_valid),
    .enable          (fcfg.enable),
    .pointer_top     (next_seq[pfh_pkg::SEQ_W-1:28]),
    .pointer_top_next(next_seq_d[pfh_pkg::SEQ_W-1:28]),
    .lost_set        (lost_set),
    .drop_kind       (drop_kind),
    .given_up        (given_up),
    .declare_due     (commit_declare_due),
    .window_empty    (window_empty)
);
