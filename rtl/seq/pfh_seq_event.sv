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
    input logic [4:0] quota_count,
    input logic    parked_valid,
    input logic    window_empty,
    input logic    load_stage,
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

    // Table summary registered for the commit stage
    input logic [4:0] commit_old_count,
    input logic commit_head_valid,
    input logic [3:0] commit_head_index,

    output event_e ev_q,
    output logic [3:0] ev_index_q,
    output logic ev_hold,
    output logic declare_due,
    output logic commit_declare_due,
    output logic [GAPS_PER_FEED-1:0] give_up_q,
    output logic [GAPS_PER_FEED-1:0] publish_q,
    output logic closing_q,
    output logic abandon_wait_q
);

  localparam int unsigned GAPS = GAPS_PER_FEED;

  logic quota_pending;
  assign quota_pending = (quota_count != '0);

  // Terms of the declarations that can fall due
  typedef struct packed {
    logic session_end_due;
    logic session_end_ready;
    logic head_abandon_due;
    logic head_publish_due;
    logic quota_due;
  } due_t;

  function automatic due_t due_terms(logic [4:0] count, logic valid, logic [3:0] index);
    due_t due;
    due.session_end_due = session_ending || (pending && (gap_boundary_due || (count == '0)));
    due.session_end_ready = (count == '0) || (gap_state[0] != GAP_FILLING);
    // Give up only a requested gap. An open gap at its abandon deadline has passed its hold
    // deadline too and still owes its request, which waits for room in the request queue.
    due.head_abandon_due = (policy == POLICY_STALL) && valid &&
        (gap_state[index] == GAP_REQUESTED) && gap_abandon_due[index];
    due.head_publish_due = (policy == POLICY_PUBLISH) && valid && gap_hold_due[index] &&
        ((gap_state[index] == GAP_REQUESTED) || ((gap_state[index] == GAP_OPEN) && gap_req_room));
    due.quota_due = quota_pending && valid;
    return due;
  endfunction

  // Decide whether a declaration is due. Until it acts, no decision places records ahead of it,
  // so that the feed's records come out as if it had acted at once.
  function automatic logic declare(due_t due);
    if (!enable || give_back || fencing || !session_valid) return 1'b0;
    if (parked_valid) return 1'b1;
    if (due.session_end_due) return due.session_end_ready;
    return table_full_pending || due.quota_due || due.head_abandon_due || due.head_publish_due;
  endfunction

  due_t live_due;
  due_t commit_due;
  logic session_end_due;
  logic session_end_ready;
  logic head_abandon_due;
  logic head_publish_due;

  assign live_due = due_terms(old_count, head_valid, head_index);
  assign commit_due = due_terms(commit_old_count, commit_head_valid, commit_head_index);
  assign session_end_due = live_due.session_end_due;
  assign session_end_ready = live_due.session_end_ready;
  assign head_abandon_due = live_due.head_abandon_due;
  assign head_publish_due = live_due.head_publish_due;
  assign declare_due = declare(live_due);
  assign commit_declare_due = declare(commit_due);

  // Name the gaps that the due declarations will give up or publish. Each due quota declaration
  // names the next gap that is neither published nor being filled, because a fill in flight
  // closes its gap before the declaration can act.
  logic [GAPS-1:0] quota_mask;
  logic [GAPS-1:0] give_up_mask;
  logic [GAPS-1:0] publish_mask;
  logic closing;
  logic abandon_wait;

  // Count the open gaps in front of each entry as a thermometer, one mux level per entry, because
  // an adder chain across the table is too slow for the request search behind it
  always_comb begin
    logic [GAPS-1:0] below;
    logic [GAPS-1:0] named;
    logic open;
    for (int j = 0; j < GAPS; j++) below[j] = (5'(j) < quota_count);
    named = '0;
    for (int i = 0; i < GAPS; i++) begin
      open = is_current[i] && (gap_state[i] != GAP_PUBLISHED) && (gap_state[i] != GAP_FILLING);
      quota_mask[i] = open && |(below & ~named);
      if (open) named = {named[GAPS-2:0], 1'b1};
    end
  end

  assign closing = enable && session_valid && session_end_due && session_end_ready;

  // Find the gaps given up without the oldest one's deadline terms, for the request search. A
  // session end with no gap left names none, so its count term is not needed here.
  logic closing_gaps;
  logic [GAPS-1:0] unrequested;

  assign closing_gaps = (session_ending || (pending && gap_boundary_due)) &&
      (gap_state[0] != GAP_FILLING);

  always_comb begin
    unrequested = '0;
    if (enable && session_valid) begin
      if (closing_gaps) unrequested = is_current;
      if (table_full_pending && (gap_state[0] != GAP_FILLING)) unrequested[0] = is_current[0];
      if (policy == POLICY_STALL) unrequested = unrequested | quota_mask;
    end
  end

  always_comb begin
    give_up_mask = unrequested;
    publish_mask = '0;
    if (enable && session_valid) begin
      if (head_abandon_due) give_up_mask[head_index] = 1'b1;
      if (head_publish_due) publish_mask[head_index] = 1'b1;
      if (policy == POLICY_PUBLISH) publish_mask = publish_mask | quota_mask;
    end
  end

  // Give up a published oldest gap without waiting, as its record moves no pointer
  logic first_published;

  assign first_published = (old_count != '0) && (gap_state[0] == GAP_PUBLISHED);

  // Park a table-full declaration while emitted units are in flight, so that its entry is freed at
  // once. Only an oldest gap with another gap of the session behind it is parked, because the held
  // run behind it must end at that gap's start.
  logic park_ready;

  assign park_ready = !parked_valid && is_current[1] &&
      ((gap_state[0] == GAP_OPEN) || (gap_state[0] == GAP_REQUESTED));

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
      // A published gap that still owes its request sends it before it is abandoned, because the
      // abandon deadline can fall due with the hold deadline or while the request queue is full
      if (is_current[i] && (gap_state[i] == GAP_PUBLISHED) && gap_abandon_due[i] && !gap_owed[i])
      begin
        pub_found = 1'b1;
        pub_index = 4'(i);
      end
      // A gap that a due declaration gives up is requested no more
      if (is_current[i] && !unrequested[i] && gap_hold_due[i] &&
          ((gap_state[i] == GAP_OPEN) || ((gap_state[i] == GAP_PUBLISHED) && gap_owed[i]))) begin
        req_found = 1'b1;
        req_index = 4'(i);
      end
    end
    abandon_wait = pub_found && declare_due;

    ev_next = EV_NONE;
    ev_next_index = '0;
    if (enable && give_back) begin
      ev_next = EV_GIVE_BACK;
      ev_next_index = head_index;
    end else if (!enable || fencing || !session_valid) begin
      ev_next = EV_NONE;
    end else if (pub_found && !declare_due) begin
      // Keep a published gap's abandoned-gap record behind the record of a declaration that is
      // already due and waits for the flight window
      ev_next = EV_PUB_ABANDON;
      ev_next_index = pub_index;
    end else if (req_found && gap_req_room) begin
      // A hold deadline that falls due with the abandon deadline still sends its request first
      ev_next = EV_REQUEST;
      ev_next_index = req_index;
    end else if (parked_valid) begin
      // Act on the parked gap before any other declaration, as it fell due first
      if (window_empty) ev_next = EV_PARKED;
    end else if (session_end_due) begin
      if (session_end_ready && (window_empty || first_published)) ev_next = EV_SESSION_END;
    end else if (table_full_pending &&
                 (window_empty || first_published || (old_count == '0) || park_ready)) begin
      ev_next = EV_TABLE_FULL;
    end else if (quota_pending && !head_valid) begin
      ev_next = EV_QUOTA;
    end else if (!window_empty) begin
      // Declare only with no emitted unit in flight, so a later give-back never holds units
      // that already have a gap record
      ev_next = EV_NONE;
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

  // Take the gaps under a due declaration in the load stage, so that they hold through the compare
  // and commit stages. Only a commit moves the table, and one always lies between them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      give_up_q      <= '0;
      publish_q      <= '0;
      closing_q      <= 1'b0;
      abandon_wait_q <= 1'b0;
    end else if (load_stage) begin
      give_up_q      <= give_up_mask;
      publish_q      <= publish_mask;
      closing_q      <= closing;
      abandon_wait_q <= abandon_wait;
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
