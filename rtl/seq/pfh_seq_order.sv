// Tracker source order and eligibility

module pfh_seq_order
  import pfh_pkg::*;
#(
    parameter  int unsigned NUM_SRC       = 9,
    parameter  int unsigned RECENT_CYCLES = 4,
    parameter  int unsigned RCV_LAG       = 12,
    localparam int unsigned SRC_POS_W     = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1
) (
    input logic  clk,
    input logic  rst_n,
    input feed_t feed_index,
    input logic  enable,
    input cyc_t  now,

    input logic      [  NUM_SRC-1:0] head_valid,
    // Only the feed and the stamp are used
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_desc_t                 head      [NUM_SRC],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [  NUM_SRC-1:0] tail_done,
    input logic      [  NUM_SRC-1:0] next_valid,
    input feed_t                     next_feed [NUM_SRC],
    input cyc_t                      next_stamp[NUM_SRC],
    input logic      [  NUM_SRC-1:0] room,
    input logic      [  NUM_SRC-1:0] older     [NUM_SRC],
    input logic      [  NUM_SRC-1:0] earlier   [NUM_SRC],
    input logic      [SRC_POS_W-1:0] sel_pos,

    input logic [SRC_POS_W-1:0] cur_pos,
    input logic                 packet_commit,
    input logic                 set_defer,
    input logic                 set_wait,
    input logic                 set_cont,
    input logic                 clear_defer,
    input logic                 end_compare,
    input logic                 pop,
    input idx_t                 run_last_idx,

    output logic [NUM_SRC-1:0] eligible,
    output logic               sel_overtaken,
    output logic [NUM_SRC-1:0] cont_valid,
    output idx_t               cont_idx     [NUM_SRC]
);

  localparam int unsigned RECENT_W = $clog2(RECENT_CYCLES + 1);
  localparam int unsigned RCV_SRC = NUM_SRC - 1;

  logic [NUM_SRC-1:0] defer_wait;
  logic [NUM_SRC-1:0] wait_tail;
  logic [RECENT_W-1:0] recent[NUM_SRC];
  logic [NUM_SRC-1:0] head_seen;
  logic [NUM_SRC-1:0] waits_order;
  logic [NUM_SRC-1:0] popped_order;
  logic [NUM_SRC-1:0] held_back;
  logic [NUM_SRC-1:0] deferred;
  logic next_known;
  logic [NUM_SRC-1:0] next_older;
  logic [NUM_SRC-1:0] next_older_d;

  // Age the packet behind the decided head against every head, ties to the lower source. It is
  // taken in every packet commit and used only after a pop, while the age matrix still holds the
  // popped head. The stamps are compared for a tie apart from the subtraction, so that the tie
  // does not wait for the difference.
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      cyc_t diff;
      diff = head[s].stamp - next_stamp[cur_pos];
      next_older_d[s] = (next_feed[cur_pos] == feed_index) && (SRC_POS_W'(s) != cur_pos) &&
          !diff[CYC_W-1] && ((head[s].stamp != next_stamp[cur_pos]) || (SRC_POS_W'(s) > cur_pos));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_known <= 1'b0;
      next_older <= '0;
    end else if (packet_commit) begin
      next_known <= next_valid[cur_pos];
      next_older <= next_older_d;
    end
  end

  // Register the head terms a cycle ahead, for the head and for the packet behind it
  // A head that any feed's tracker pops is replaced by the packet behind it, and the decoder then
  // drops next_valid, so the current head's terms are selected with no compare on the head port.
  // The lag is taken from the cycle count plus one, which relies on the count stepping by one
  // every cycle.
  logic [NUM_SRC-1:0] head_match_q;
  logic [NUM_SRC-1:0] next_match_q;
  logic [NUM_SRC-1:0] next_valid_q;
  logic head_settled_q;
  logic next_settled_q;
  cyc_t soon;

  assign soon = now + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_match_q   <= '0;
      next_match_q   <= '0;
      next_valid_q   <= '0;
      head_settled_q <= 1'b0;
      next_settled_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        head_match_q[s] <= (head[s].feed == feed_index);
        next_match_q[s] <= (next_feed[s] == feed_index);
      end
      next_valid_q   <= next_valid;
      head_settled_q <= ((soon - head[RCV_SRC].stamp) >= cyc_t'(RCV_LAG));
      next_settled_q <= ((soon - next_stamp[RCV_SRC]) >= cyc_t'(RCV_LAG));
    end
  end

  // Select the terms of the head shown now
  logic [NUM_SRC-1:0] advanced;
  logic [NUM_SRC-1:0] feed_match;
  logic rcv_settled;

  assign advanced    = next_valid_q & ~next_valid;
  assign feed_match  = (advanced & next_match_q) | (~advanced & head_match_q);
  assign rcv_settled = advanced[RCV_SRC] ? next_settled_q : head_settled_q;

  // A recovered head that waits out its lag still holds back every younger head, so nothing
  // overtakes it meanwhile
  logic rcv_waits;

  assign rcv_waits = head_valid[RCV_SRC] && feed_match[RCV_SRC] && !rcv_settled;

  // Keep header order across sources. A head is held back behind an older packet that waits for its
  // tail to be stored, and behind a source popped in the last few cycles whose next head may be
  // older. Until the decoder shows a popped source's next head and its age is registered, the age
  // matrix still holds the popped head. When the packet behind the popped head was already known
  // at the commit, its own age decides. Otherwise the popped head is a bound, and as the next head
  // of a source is stamped strictly after the popped one, only a popped head stamped strictly
  // earlier can hide an older next head.
  always_comb begin
    for (int t = 0; t < NUM_SRC; t++) begin
      waits_order[t]  = wait_tail[t] && !tail_done[t];
      popped_order[t] = (recent[t] != '0) && !next_known && head_valid[t] && feed_match[t];
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      held_back[s] = 1'b0;
      for (int t = 0; t < NUM_SRC; t++) begin
        if ((t != s) && ((waits_order[t] && older[t][s]) || (popped_order[t] && earlier[t][s])))
          held_back[s] = 1'b1;
        if ((t != s) && (recent[t] != '0) && next_known && next_older[s]) held_back[s] = 1'b1;
        if ((t != s) && (t == RCV_SRC) && rcv_waits && older[t][s]) held_back[s] = 1'b1;
      end
    end
  end

  // Count a deferred source as released during the commit of an end report, which always clears
  // the deferrals, so the registered pick already sees it in the cycle after. The commit stage
  // always follows the compare stage, so the end commit is registered from the compare.
  logic end_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) end_commit <= 1'b0;
    else end_commit <= end_compare;
  end

  assign deferred = end_commit ? '0 : defer_wait;

  // Source eligibility
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      eligible[s] = head_valid[s] && head_seen[s] && feed_match[s] &&
          !deferred[s] && (!wait_tail[s] || tail_done[s]) && !held_back[s] && room[s] &&
          (recent[s] == '0) && ((s != RCV_SRC) || rcv_settled);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) head_seen <= '0;
    else head_seen <= head_valid;
  end

  // Skip a registered pick that a head made eligible since is older than, such as a deferred copy
  // whose packet has just ended
  always_comb begin
    sel_overtaken = 1'b0;
    for (int t = 0; t < NUM_SRC; t++) begin
      if ((SRC_POS_W'(t) != sel_pos) && eligible[t] && older[t][sel_pos]) sel_overtaken = 1'b1;
    end
  end

  // Per-source decision state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      defer_wait <= '0;
      wait_tail  <= '0;
      cont_valid <= '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        cont_idx[s] <= '0;
        recent[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (recent[s] != '0) recent[s] <= recent[s] - 1'b1;
      end
      // A disabled feed frames nothing more, so no end report will release a deferred source
      if (clear_defer || !enable) defer_wait <= '0;
      if (set_defer) defer_wait[cur_pos] <= 1'b1;
      if (set_wait) wait_tail[cur_pos] <= 1'b1;
      if (set_cont) begin
        cont_valid[cur_pos] <= 1'b1;
        cont_idx[cur_pos]   <= run_last_idx + 1'b1;
      end
      if (pop) begin
        wait_tail[cur_pos] <= 1'b0;
        cont_valid[cur_pos] <= 1'b0;
        recent[cur_pos] <= RECENT_W'(RECENT_CYCLES);
      end
    end
  end

endmodule
