// Gap and recovery controller

module pfh_gap_ctrl
  import pfh_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    // Only the deadlines and the enable are used
    /* verilator lint_off UNUSEDSIGNAL */
    input feed_cfg_t       fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cyc_t            cycle,
          pfh_gap_if.gap   gap,
          pfh_req_if.gap   req,
          pfh_flush_if.gap flush
);

  localparam int unsigned GAPS = GAPS_PER_FEED;
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_W = SESSION_W + SEQ_W + 64;

  typedef struct packed {
    logic       valid;
    logic       newer;
    logic       owed;
    logic [1:0] state;
    seq_t       first;
    seq_t       stop;
    logic       prev_valid;
    blk_t       prev;
    logic       next_valid;
    blk_t       next;
    cyc_t       hold_at;
    cyc_t       abandon_at;
  } entry_t;

  entry_t table_q   [GAPS];
  entry_t written   [GAPS];
  entry_t table_d   [GAPS];
  entry_t new_entry;

  cyc_t   now;
  cyc_t   fresh_hold;
  cyc_t   fresh_abandon;
  logic   boundary_active;
  cyc_t   boundary_at;

  assign now = cycle;

  // Fresh deadlines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_hold    <= '0;
      fresh_abandon <= '0;
    end else begin
      fresh_hold    <= now + cyc_t'(fcfg.hold_cycles) + 1'b1;
      fresh_abandon <= now + cyc_t'(fcfg.abandon_cycles) + 1'b1;
    end
  end

  // Apply the write to its entry
  always_comb begin
    for (int i = 0; i < GAPS; i++) begin
      written[i] = table_q[i];
      if (gap.wr_valid && (gap.wr_index == 4'(i))) begin
        written[i].state      = gap.wr_state;
        written[i].first      = gap.wr_first;
        written[i].stop       = gap.wr_stop;
        written[i].prev_valid = gap.wr_prev_valid;
        written[i].prev       = gap.wr_prev;
        written[i].next_valid = gap.wr_next_valid;
        written[i].next       = gap.wr_next;
        if (gap.req_push) written[i].owed = 1'b0;
        else if (gap.wr_owed) written[i].owed = 1'b1;
      end
      if (gap.pnext_valid && (gap.pnext_index == 4'(i))) begin
        written[i].next_valid = 1'b1;
        written[i].next       = gap.pnext;
      end
      if (gap.nprev_valid && (gap.nprev_index == 4'(i))) begin
        written[i].prev_valid = 1'b1;
        written[i].prev       = gap.nprev;
      end
    end
  end

  // Copy the deadlines of the written entry
  // A write never changes deadlines, so the late write index selects among the table registers
  // rather than among the written entries.
  cyc_t copy_hold;
  cyc_t copy_abandon;

  assign copy_hold = table_q[gap.wr_index].hold_at;
  assign copy_abandon = table_q[gap.wr_index].abandon_at;

  // Build the inserted entry
  always_comb begin
    new_entry            = '0;
    new_entry.valid      = 1'b1;
    new_entry.newer      = gap.ins_newer;
    new_entry.owed       = gap.ins_copy ? table_q[gap.wr_index].owed : gap.ins_owed;
    new_entry.state      = gap.ins_state;
    new_entry.first      = gap.ins_first;
    new_entry.stop       = gap.ins_stop;
    new_entry.prev_valid = gap.ins_prev_valid;
    new_entry.prev       = gap.ins_prev;
    new_entry.next_valid = gap.ins_next_valid;
    new_entry.next       = gap.ins_next;
    if (gap.ins_copy) begin
      new_entry.hold_at    = copy_hold;
      new_entry.abandon_at = copy_abandon;
    end else begin
      new_entry.hold_at    = fresh_hold;
      new_entry.abandon_at = fresh_abandon;
    end
  end

  // Deadlines that fall due in the next cycle
  // The due flags are registered a cycle ahead from the cycle count plus one, so that no
  // subtraction lies between the table and the tracker's event select. This relies on the count
  // stepping by one every cycle.
  cyc_t            soon;
  cyc_t            hold_at            [GAPS];
  cyc_t            abandon_at         [GAPS];
  logic [GAPS-1:0] hold_soon;
  logic [GAPS-1:0] abandon_soon;
  logic            fresh_hold_soon;
  logic            fresh_abandon_soon;
  logic            new_hold_soon;
  logic            new_abandon_soon;

  assign soon = now + 1'b1;

  always_comb begin
    for (int i = 0; i < GAPS; i++) begin
      cyc_t hold_diff;
      cyc_t abandon_diff;
      hold_at[i]      = table_q[i].hold_at;
      abandon_at[i]   = table_q[i].abandon_at;
      hold_diff       = soon - hold_at[i];
      abandon_diff    = soon - abandon_at[i];
      hold_soon[i]    = !hold_diff[CYC_W-1];
      abandon_soon[i] = !abandon_diff[CYC_W-1];
    end
  end

  always_comb begin
    cyc_t hold_diff;
    cyc_t abandon_diff;
    hold_diff          = soon - fresh_hold;
    abandon_diff       = soon - fresh_abandon;
    fresh_hold_soon    = !hold_diff[CYC_W-1];
    fresh_abandon_soon = !abandon_diff[CYC_W-1];
    new_hold_soon      = gap.ins_copy ? hold_soon[gap.wr_index] : fresh_hold_soon;
    new_abandon_soon   = gap.ins_copy ? abandon_soon[gap.wr_index] : fresh_abandon_soon;
  end

  // Shift for an insert or a removal, the due flags with their entries
  logic [GAPS-1:0] hold_due_d;
  logic [GAPS-1:0] abandon_due_d;
  logic [GAPS-1:0] hold_due_q;
  logic [GAPS-1:0] abandon_due_q;

  always_comb begin
    for (int i = 0; i < GAPS; i++) begin
      table_d[i] = written[i];
      hold_due_d[i] = table_q[i].valid && hold_soon[i];
      abandon_due_d[i] = table_q[i].valid && abandon_soon[i];
      if (gap.ins_valid) begin
        if (4'(i) == gap.ins_index) begin
          table_d[i] = new_entry;
          hold_due_d[i] = new_hold_soon;
          abandon_due_d[i] = new_abandon_soon;
        end else if ((i > 0) && (4'(i) > gap.ins_index)) begin
          table_d[i] = written[(i>0)?i-1 : 0];
          hold_due_d[i] = table_q[(i>0)?i-1 : 0].valid && hold_soon[(i>0)?i-1 : 0];
          abandon_due_d[i] = table_q[(i>0)?i-1 : 0].valid && abandon_soon[(i>0)?i-1 : 0];
        end
      end else if (gap.rm_valid && (4'(i) >= gap.rm_index)) begin
        if (i == GAPS - 1) begin
          table_d[i] = '0;
          hold_due_d[i] = 1'b0;
          abandon_due_d[i] = 1'b0;
        end else begin
          table_d[i] = written[(i<GAPS-1)?i+1 : i];
          hold_due_d[i] = table_q[(i<GAPS-1)?i+1 : i].valid && hold_soon[(i<GAPS-1)?i+1 : i];
          abandon_due_d[i] = table_q[(i<GAPS-1)?i+1 : i].valid && abandon_soon[(i<GAPS-1)?i+1 : i];
        end
      end
    end
  end

  // Table registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < GAPS; i++) table_q[i] <= '0;
      hold_due_q    <= '0;
      abandon_due_q <= '0;
    end else if (gap.clear) begin
      for (int i = 0; i < GAPS; i++) table_q[i] <= '0;
      hold_due_q    <= '0;
      abandon_due_q <= '0;
    end else begin
      for (int i = 0; i < GAPS; i++) begin
        table_q[i] <= table_d[i];
        if (gap.promote) table_q[i].newer <= 1'b0;
      end
      hold_due_q    <= hold_due_d;
      abandon_due_q <= abandon_due_d;
    end
  end

  // Export the table and its deadlines
  always_comb begin
    for (int i = 0; i < GAPS; i++) begin
      gap.valid[i]       = table_q[i].valid;
      gap.newer[i]       = table_q[i].valid && table_q[i].newer;
      gap.owed[i]        = table_q[i].valid && table_q[i].owed;
      gap.state[i]       = table_q[i].state;
      gap.first[i]       = table_q[i].first;
      gap.stop[i]        = table_q[i].stop;
      gap.prev_valid[i]  = table_q[i].prev_valid;
      gap.prev[i]        = table_q[i].prev;
      gap.next_valid[i]  = table_q[i].next_valid;
      gap.next[i]        = table_q[i].next;
      gap.hold_due[i]    = hold_due_q[i];
      gap.abandon_due[i] = abandon_due_q[i];
    end
  end

  // Count valid entries
  always_comb begin
    gap.count = '0;
    for (int i = 0; i < GAPS; i++) gap.count = gap.count + 5'(table_q[i].valid);
  end

  // Session boundary deadline, its due flag a cycle ahead like the entries'
  cyc_t boundary_diff;
  logic boundary_due_q;

  assign boundary_diff = soon - boundary_at;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_active <= 1'b0;
      boundary_at     <= '0;
      boundary_due_q  <= 1'b0;
    end else if (gap.clear) begin
      boundary_active <= 1'b0;
      boundary_due_q  <= 1'b0;
    end else if (gap.boundary_start) begin
      boundary_active <= 1'b1;
      boundary_at     <= fresh_hold;
      boundary_due_q  <= fresh_hold_soon;
    end else begin
      boundary_due_q <= boundary_active && !boundary_diff[CYC_W-1];
    end
  end

  assign gap.boundary_due = boundary_due_q;

  // Recovery request queue
  logic [              REQ_W-1:0] req_in;
  logic [              REQ_W-1:0] req_out;
  logic                           req_fifo_ready;
  logic                           req_fifo_valid;
  // Level is not needed, the ready output gives the room
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REQ_DEPTH+1)-1:0] req_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_in = {gap.req_session, gap.req_first, gap.req_count};

  pfh_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gap.req_push),
      .in_ready (req_fifo_ready),
      .in_data  (req_in),
      .out_valid(req_fifo_valid),
      .out_ready(req.ready || !fcfg.enable),
      .out_data (req_out),
      .count    (req_level)
  );

  // Drop the queued requests of a disabled feed, one a cycle
  assign req.valid = req_fifo_valid && fcfg.enable;
  assign flush.request_valid = req_fifo_valid;

  assign gap.req_room = req_fifo_ready;
  assign {req.session, req.first, req.count} = req_out;

endmodule
