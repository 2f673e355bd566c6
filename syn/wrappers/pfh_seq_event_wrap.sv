// Tracker event select synthesis wrapper

module pfh_seq_event_wrap
  import pfh_pkg::*;
  import pfh_seq_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             enable,
    input  policy_e                          policy,
    input  logic                             give_back,
    input  logic                             fencing,
    input  logic                             session_valid,
    input  logic                             session_ending,
    input  logic                             pending,
    input  logic                             table_full_pending,
    input  logic    [              4:0]      quota_count,
    input  logic                             parked_valid,
    input  logic                             window_empty,
    input  logic                             load_stage,
    input  logic                             commit_stage,
    input  logic    [GAPS_PER_FEED-1:0]      is_current,
    input  logic    [              4:0]      old_count,
    input  logic                             head_valid,
    input  logic    [              3:0]      head_index,
    input  logic    [GAPS_PER_FEED-1:0][1:0] gap_state,
    input  logic    [GAPS_PER_FEED-1:0]      gap_abandon_due,
    input  logic    [GAPS_PER_FEED-1:0]      gap_hold_due,
    input  logic    [GAPS_PER_FEED-1:0]      gap_owed,
    input  logic                             gap_req_room,
    input  logic                             gap_boundary_due,
    input  logic    [              4:0]      commit_old_count,
    input  logic                             commit_head_valid,
    input  logic    [              3:0]      commit_head_index,
    output event_e                           ev_q,
    output logic    [              3:0]      ev_index_q,
    output logic                             ev_hold,
    output logic                             commit_declare_due,
    output logic    [GAPS_PER_FEED-1:0]      give_up_q,
    output logic    [GAPS_PER_FEED-1:0]      publish_q,
    output logic                             closing_q,
    output logic                             abandon_wait_q
);

  logic [1:0] gap_state_array[GAPS_PER_FEED];

  // Unpack the gap states
  for (genvar index = 0; index < GAPS_PER_FEED; index++) begin : g_gap
    assign gap_state_array[index] = gap_state[index];
  end

  pfh_seq_event u_event (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (enable),
      .policy            (policy),
      .give_back         (give_back),
      .fencing           (fencing),
      .session_valid     (session_valid),
      .session_ending    (session_ending),
      .pending           (pending),
      .table_full_pending(table_full_pending),
      .quota_count       (quota_count),
      .parked_valid      (parked_valid),
      .window_empty      (window_empty),
      .load_stage        (load_stage),
      .commit_stage      (commit_stage),
      .is_current        (is_current),
      .old_count         (old_count),
      .head_valid        (head_valid),
      .head_index        (head_index),
      .gap_state         (gap_state_array),
      .gap_abandon_due   (gap_abandon_due),
      .gap_hold_due      (gap_hold_due),
      .gap_owed          (gap_owed),
      .gap_req_room      (gap_req_room),
      .gap_boundary_due  (gap_boundary_due),
      .commit_old_count  (commit_old_count),
      .commit_head_valid (commit_head_valid),
      .commit_head_index (commit_head_index),
      .ev_q              (ev_q),
      .ev_index_q        (ev_index_q),
      .ev_hold           (ev_hold),
      // The tracker reads the live declaration only in its bound checker
      .declare_due       (),
      .commit_declare_due(commit_declare_due),
      .give_up_q         (give_up_q),
      .publish_q         (publish_q),
      .closing_q         (closing_q),
      .abandon_wait_q    (abandon_wait_q)
  );
endmodule
