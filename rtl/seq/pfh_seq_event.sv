// Tracker gap events

module pfh_seq_event
  import pfh_pkg::*;
  import pfh_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    enable,
    input policy_e policy,
    input logic    give_back,
    input logic    fencing,
    input logic    session_valid,
    input logic    session_ending,
    input logic    pending,
    input logic    table_full_pending,
    input logic    quota_pending,
    input logic    window_empty,
    input logic    commit_stage,

    input logic [GAPS_PER_FEED-1:0] is_current,
    input logic [4:0] old_count,
    input logic head_valid,
    input logic [3:0] head_index,
    input logic [1:0] gap_state[GAPS_PER_FEED],
    input logic [GAPS_PER_FEED-1:0] gap_abandon_due,
    input logic [GAPS_PER_FEED-1:0] gap_hold_due,
    input logic [GAPS_PER_FEED-1:0] gap_owed,
    input logic gap_req_room,
    input logic gap_boundary_due,

    output event_e ev_q,
    output logic [3:0] ev_index_q,
    output logic ev_hold,
    output logic declare_due
);

  localparam int unsigned GAPS = GAPS_PER_FEED;

  // Name the declarations that wait for an empty flight window
  logic session_end_due;
  logic session_end_ready;
  logic head_abandon_due;
  logic head_publish_due;

  assign session_end_due = session_ending || (pending && (gap_boundary_due || (old_count == '0)));
  assign session_end_ready = (old_count == '0) || (gap_state[0] != GAP_FILLING);
  assign head_abandon_due = (policy == POLICY_STALL) && head_valid &&
      (gap_state[head_index] != GAP_FILLING) && gap_abandon_due[head_index];
  assign head_publish_due = (policy == POLICY_PUBLISH) && head_valid && gap_hold_due[head_index] &&
      ((gap_state[head_index] == GAP_REQUESTED) ||
       ((gap_state[head_index] == GAP_OPEN) && gap_req_room));

  // Event candidate, dropped in the cycle after a commit because the table moves
  event_e ev_next;
  logic [3:0] ev_next_index;

  always_comb begin
    logic pub_found;
    logic [3:0] pub_index;
    logic req_found;
    logic [3:0] req_index;
    pub_found = 1'b0;
    pub_index = '0;
    req_found = 1'b0;
    req_index = '0;
    for (int i = GAPS - 1; i >= 0; i--) begin
      if (is_current[i] && (gap_state[i] == GAP_PUBLISHED) && gap_abandon_due[i]) begin
        pub_found = 1'b1;
        pub_index = 4'(i);
      end
      if (is_current[i] && gap_hold_due[i] &&
          ((gap_state[i] == GAP_OPEN) || ((gap_state[i] == GAP_PUBLISHED) && gap_owed[i]))) begin
        req_found = 1'b1;
        req_index = 4'(i);
      end
    end

    ev_next = EV_NONE;
    ev_next_index = '0;
    if (enable && give_back) begin
      ev_next = EV_GIVE_BACK;
      ev_next_index = head_index;
    end else if (!enable || fencing || !session_valid) begin
      ev_next = EV_NONE;
    end else if (pub_found) begin
      ev_next = EV_PUB_ABANDON;
      ev_next_index = pub_index;
    end else if (req_found && gap_req_room) begin
      // A hold deadline that falls due with the abandon deadline still sends its request first
      ev_next = EV_REQUEST;
      ev_next_index = req_index;
    end else if (!window_empty) begin
      // Declare only with no emitted unit in flight, so a later give-back never holds units
      // that already have a gap record
      ev_next = EV_NONE;
    end else if (session_end_due) begin
      if (session_end_ready) ev_next = EV_SESSION_END;
    end else if (table_full_pending) begin
      ev_next = EV_TABLE_FULL;
    end else if (head_abandon_due) begin
      ev_next = EV_HEAD_ABANDON;
      ev_next_index = head_index;
    end else if (head_publish_due) begin
      ev_next = EV_HEAD_PUBLISH;
      ev_next_index = head_index;
    end else if (quota_pending) begin
      ev_next = EV_QUOTA;
      ev_next_index = head_index;
    end
  end

  // A declaration is due. It acts once no emitted unit is in flight, and until then no packet is
  // emitted and no gap is filled, so that the feed's records come out as if it had acted at once
  // and new emissions cannot keep it waiting.
  always_comb begin
    declare_due = 1'b0;
    if (enable && !give_back && !fencing && session_valid) begin
      if (session_end_due) begin
        declare_due = session_end_ready;
      end else begin
        declare_due = table_full_pending || quota_pending || head_abandon_due || head_publish_due;
      end
    end
  end

  // Hold packets back for one cycle after a commit when an event was waiting, to avoid
  // starving the events under back-to-back decisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q       <= EV_NONE;
      ev_index_q <= '0;
      ev_hold    <= 1'b0;
    end else begin
      ev_q       <= commit_stage ? EV_NONE : ev_next;
      ev_index_q <= ev_next_index;
      ev_hold    <= commit_stage && (ev_next != EV_NONE);
    end
  end

endmodule
