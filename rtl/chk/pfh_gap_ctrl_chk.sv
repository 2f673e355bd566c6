// Gap controller checker

module pfh_gap_ctrl_chk
  import pfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cyc_t                     now,
    input cyc_t                     hold_at        [GAPS_PER_FEED],
    input cyc_t                     abandon_at     [GAPS_PER_FEED],
    input logic [GAPS_PER_FEED-1:0] hold_due,
    input logic [GAPS_PER_FEED-1:0] abandon_due,
    input logic                     boundary_active,
    input cyc_t                     boundary_at,
    input logic                     boundary_due,

    input logic [GAPS_PER_FEED-1:0] valid,
    input logic [              1:0] state[GAPS_PER_FEED],
    input seq_t                     first[GAPS_PER_FEED],
    input seq_t                     stop [GAPS_PER_FEED],
    input logic [              4:0] count,
    input logic [GAPS_PER_FEED-1:0] newer,

    input logic ins_valid,
    input logic rm_valid,
    input logic clear,

    input logic req_push,
    input logic req_room,
    input logic req_valid,
    input logic req_ready,
    input seq_t req_first,
    input logic [63:0] req_count
);

  localparam logic [1:0] PUBLISHED = 2'd2;

  // One shift per cycle, never past a full table
  a_one_shift :
  assert property (@(posedge clk) disable iff (!rst_n) !(ins_valid && rm_valid));

  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_valid && !clear |-> (count < 5'(GAPS_PER_FEED)));

  a_remove_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rm_valid |-> (count != '0));

  // The due flags are formed a cycle ahead, so the cycle count must step by one
  a_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (now == $past(now) + 1'b1));

  cyc_t boundary_diff;

  assign boundary_diff = now - boundary_at;

  a_boundary_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_due == (boundary_active && !boundary_diff[CYC_W-1]));

  for (genvar i = 0; i < GAPS_PER_FEED; i++) begin : g_due
    cyc_t hold_diff;
    cyc_t abandon_diff;

    assign hold_diff = now - hold_at[i];
    assign abandon_diff = now - abandon_at[i];

    a_hold_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_due[i] == (valid[i] && !hold_diff[CYC_W-1]));

    a_abandon_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        abandon_due[i] == (valid[i] && !abandon_diff[CYC_W-1]));
  end

  // Entries are packed, non-empty, the pending session's last, and within a session in sequence
  // order with published ones first
  for (genvar i = 0; i < GAPS_PER_FEED; i++) begin : g_entry
    a_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) valid[i] |-> seq_before(
        first[i], stop[i]
    ));

    if (i + 1 < GAPS_PER_FEED) begin : g_pair
      a_packed :
      assert property (@(posedge clk) disable iff (!rst_n) valid[i+1] |-> valid[i]);

      a_pending_last :
      assert property (@(posedge clk) disable iff (!rst_n) valid[i+1] && newer[i] |-> newer[i+1]);

      a_ordered :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid[i+1] && (newer[i+1] == newer[i]) |-> !seq_before(
          first[i+1], stop[i]
      ));

      a_published_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid[i+1] && (newer[i+1] == newer[i]) && (state[i+1] == PUBLISHED) |->
          (state[i] == PUBLISHED));
    end
  end

  // Requests are queued only with room and held until taken
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> req_room);

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_first
  ) && $stable(
      req_count
  ));

endmodule

bind pfh_gap_ctrl pfh_gap_ctrl_chk u_pfh_gap_ctrl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .now            (now),
    .hold_at        (hold_at),
    .abandon_at     (abandon_at),
    .hold_due       (gap.hold_due),
    .abandon_due    (gap.abandon_due),
    .boundary_active(boundary_active),
    .boundary_at    (boundary_at),
    .boundary_due   (gap.boundary_due),
    .valid          (gap.valid),
    .state          (gap.state),
    .first          (gap.first),
    .stop           (gap.stop),
    .count          (gap.count),
    .newer          (gap.newer),
    .ins_valid      (gap.ins_valid),
    .rm_valid       (gap.rm_valid),
    .clear          (gap.clear),
    .req_push       (gap.req_push),
    .req_room       (gap.req_room),
    .req_valid      (req.valid),
    .req_ready      (req.ready),
    .req_first      (req.first),
    .req_count      (req.count)
);
