// Record sequencer proof wrapper

module pfh_record_seq_formal
  import pfh_pkg::*;
#(
    parameter  int unsigned NUM_FEEDS      = 2,
    parameter  int unsigned NUM_ENGINES    = 2,
    parameter  bit          CHECK_ORDER    = 1'b1,
    parameter  bit          CHECK_PROGRESS = 1'b1,
    parameter  int unsigned RES_DEPTH      = 3,
    parameter  int unsigned INS_DEPTH      = 2,
    localparam int unsigned NUM_SRC        = NUM_ENGINES + NUM_FEEDS,
    localparam int unsigned SRC_W          = $clog2(NUM_SRC)
) (
    input logic clk,
    input logic rst_n,

    // Ticket issue and hand-over to an engine or an inserted-record queue
    input logic                issue_valid,
    input logic  [  SRC_W-1:0] issue_target,
    input feed_t               issue_feed,
    input logic  [NUM_SRC-1:0] offer,
    input logic                m_tready
);

  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam int unsigned WAIT_W = 8;

  pfh_res_if res_bus[NUM_ENGINES] ();
  pfh_ins_if ins_bus[NUM_FEEDS] ();
  pfh_cnt_if #(
      .NUM_SRC  (1),
      .NUM_FEEDS(NUM_FEEDS)
  ) cnt_bus ();

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg_bus ();
  pfh_flush_if flush_bus[NUM_FEEDS] ();

  // Keep every feed enabled
  // The drop of a disabled feed's records is left to the feed_disable test.
  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      cfg_bus.feed[f] = feed_cfg_t'('0);
      cfg_bus.feed[f].enable = 1'b1;
    end
  end

  logic [REC_W-1:0] m_tdata;
  logic             m_tvalid;

  pfh_record_seq #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES),
      .RES_DEPTH  (RES_DEPTH),
      .INS_DEPTH  (INS_DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .res     (res_bus),
      .ins     (ins_bus),
      .m_tdata (m_tdata),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .cnt     (cnt_bus),
      .flush   (flush_bus)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Issue tickets in order per feed, as the framers do
  ticket_t issued[NUM_FEEDS];
  feed_t target_feed;
  logic [NUM_SRC-1:0] src_room;
  logic [NUM_SRC-1:0] src_load;

  always_comb begin
    target_feed = issue_feed;
    if (32'(issue_target) >= NUM_ENGINES) target_feed = feed_t'(32'(issue_target) - NUM_ENGINES);
    src_load = '0;
    if (issue_valid && 32'(issue_target) < NUM_SRC && 32'(target_feed) < NUM_FEEDS &&
        src_room[issue_target])
      src_load[issue_target] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FEEDS; f++) issued[f] <= '0;
    end else if (src_load != '0) begin
      issued[FEED_IDX_W'(target_feed)] <= issued[FEED_IDX_W'(target_feed)] + 1'b1;
    end
  end

  // Hold each source's records two deep, in order, to stand for an engine's own latency
  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0] src_pop;
  feed_t src_feed[NUM_SRC];
  ticket_t src_ticket[NUM_SRC];
  logic [1:0] src_count[NUM_SRC];
  feed_t src_feed_next[NUM_SRC];
  ticket_t src_ticket_next[NUM_SRC];

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    logic [1:0] count;
    feed_t feed_0;
    feed_t feed_1;
    ticket_t ticket_0;
    ticket_t ticket_1;

    assign src_room[s] = count != 2'd2;
    assign src_valid[s] = count != 2'd0;
    assign src_feed[s] = feed_0;
    assign src_ticket[s] = ticket_0;
    assign src_count[s] = count;
    assign src_feed_next[s] = feed_1;
    assign src_ticket_next[s] = ticket_1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count <= '0;
      end else begin
        count <= count + 2'(src_load[s]) - 2'(src_pop[s]);
        if (src_pop[s]) begin
          feed_0   <= feed_1;
          ticket_0 <= ticket_1;
        end
        if (src_load[s]) begin
          if (count == 2'd0 || (count == 2'd1 && src_pop[s])) begin
            feed_0   <= target_feed;
            ticket_0 <= issued[FEED_IDX_W'(target_feed)];
          end else begin
            feed_1   <= target_feed;
            ticket_1 <= issued[FEED_IDX_W'(target_feed)];
          end
        end
      end
    end
  end

  // Drive engine results and inserted records, the ticket also in the sequence field
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    always_comb begin
      res_bus[e].valid = src_valid[e] && offer[e];
      res_bus[e].result = '0;
      res_bus[e].result.kind = REC_MESSAGE;
      res_bus[e].result.meta.feed = src_feed[e];
      res_bus[e].result.meta.ticket = src_ticket[e];
      res_bus[e].result.meta.seq = seq_t'(src_ticket[e]);
      src_pop[e] = res_bus[e].valid && res_bus[e].ready;
    end
  end

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_inserted
    always_comb begin
      ins_bus[f].valid = src_valid[NUM_ENGINES+f] && offer[NUM_ENGINES+f];
      ins_bus[f].meta = '0;
      ins_bus[f].meta.rec.kind = REC_GAP;
      ins_bus[f].meta.feed = src_feed[NUM_ENGINES+f];
      ins_bus[f].meta.ticket = src_ticket[NUM_ENGINES+f];
      ins_bus[f].meta.seq = seq_t'(src_ticket[NUM_ENGINES+f]);
      src_pop[NUM_ENGINES+f] = ins_bus[f].valid && ins_bus[f].ready;
    end
  end

  // Count what each feed has emitted
  record_t out_record;
  logic out_fire;
  logic [FEED_IDX_W-1:0] out_feed;
  ticket_t emitted[NUM_FEEDS];

  assign out_record = m_tdata;
  assign out_fire   = m_tvalid && m_tready;
  assign out_feed   = FEED_IDX_W'(out_record.feed);

  ticket_t expected;

  assign expected = emitted[out_feed];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FEEDS; f++) emitted[f] <= '0;
    end else if (out_fire) begin
      emitted[out_feed] <= emitted[out_feed] + 1'b1;
    end
  end

  // Check progress in a task of its own, which pdr closes
  if (CHECK_PROGRESS) begin : g_progress_check
    // Take an eligible head before NUM_SRC takes of others
    logic [NUM_SRC-1:0] eligible;
    logic [NUM_SRC-1:0] grant;
    logic take;

    assign eligible = u_dut.eligible;
    assign grant = u_dut.grant;
    assign take = u_dut.take;

    for (genvar c = 0; c < NUM_SRC; c++) begin : g_progress
      logic [WAIT_W-1:0] passed_over;

      always_ff @(posedge clk) begin
        if (!rst_n || !eligible[c] || (take && grant[c])) begin
          passed_over <= '0;
        end else if (take && passed_over != '1) begin
          passed_over <= passed_over + 1'b1;
        end
      end

      a_eligible_taken :
      assert property (@(posedge clk) !rst_n || 32'(passed_over) < NUM_SRC);
    end

    // Take a record in the second of two accepting cycles at the latest
    logic idle_ready;

    always_ff @(posedge clk) begin
      idle_ready <= rst_n && m_tready && (eligible != '0) && !take;
    end

    a_take_when_ready :
    assert property (@(posedge clk) !rst_n || !idle_ready || !m_tready || eligible == '0 || take);
  end

  // Check order and the records in flight in the other task, by k-induction
  if (CHECK_ORDER) begin : g_order
    // Emit each feed's records in ticket order, none twice and none skipped
    a_out_feed :
    assert property (@(posedge clk) !rst_n || !out_fire || 32'(out_record.feed) < NUM_FEEDS);

    a_out_order :
    assert property (@(posedge clk) !rst_n || !out_fire || out_record.seq == seq_t'(expected));

    // Keep each feed's tickets in flight within half the ticket space
    for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_window
      ticket_t spread;

      assign spread = issued[f] - emitted[f];

      a_window :
      assert property (@(posedge clk) !rst_n || 32'(spread) < (1 << (TICKET_W - 1)));
    end
  end

  // Count the records in flight and place each output-stage record, which lets induction close
  if (CHECK_ORDER) begin : g_flight

    record_t skid_record;
    logic skid_valid;
    logic [7:0] in_flight[NUM_FEEDS];
    logic [1:0] staged[NUM_FEEDS];
    logic malformed;
    logic [NUM_ENGINES-1:0] res_ptr_ok;
    logic [NUM_FEEDS-1:0] ins_ptr_ok;

    assign skid_record = u_dut.u_out.skid_data;
    assign skid_valid  = u_dut.u_out.skid_valid;

    // Fields of the sequencer's queue entries that the invariants read. The stamp fields between
    // ticket and sequence are 51 bits in a result and 35 bits in an inserted record.
    typedef struct packed {
      feed_t                    feed;
      ticket_t                  ticket;
      logic [50:0]              stamp;
      seq_t                     seq;
      logic [TIME_W+BODY_W-1:0] rest;
    } res_view_t;

    typedef struct packed {
      ticket_t             ticket;
      logic [34:0]         stamp;
      seq_t                seq;
      logic [TIME_W+127:0] rest;
    } ins_view_t;

    res_view_t res_entry[NUM_ENGINES][RES_DEPTH];
    ins_view_t ins_entry[NUM_FEEDS][INS_DEPTH];
    logic [2:0] res_fill[NUM_ENGINES];
    logic [2:0] ins_fill[NUM_FEEDS];

    // Read entry j behind each queue head and check the pointers, both modulo the queue's depth.
    // A full queue has equal pointers.
    for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_res_ptr
      int unsigned rd;
      int unsigned wr;
      int unsigned fill;

      assign rd = 32'(u_dut.g_res[e].u_queue.rd_ptr);
      assign wr = 32'(u_dut.g_res[e].u_queue.wr_ptr);
      assign fill = 32'(u_dut.g_res[e].u_queue.count);
      assign res_fill[e] = 3'(fill);
      for (genvar j = 0; j < RES_DEPTH; j++) begin : g_entry
        assign res_entry[e][j] =
            u_dut.g_res[e].u_queue.mem[(rd + j >= RES_DEPTH) ? rd + j - RES_DEPTH : rd + j];
      end
      assign res_ptr_ok[e] = rd < RES_DEPTH && wr < RES_DEPTH && fill <= RES_DEPTH &&
          ((wr >= rd) ? wr - rd : wr + RES_DEPTH - rd) == ((fill == RES_DEPTH) ? 0 : fill);
    end

    for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_ins_ptr
      int unsigned rd;
      int unsigned wr;
      int unsigned fill;

      assign rd = 32'(u_dut.g_ins[f].u_queue.rd_ptr);
      assign wr = 32'(u_dut.g_ins[f].u_queue.wr_ptr);
      assign fill = 32'(u_dut.g_ins[f].u_queue.count);
      assign ins_fill[f] = 3'(fill);
      for (genvar j = 0; j < INS_DEPTH; j++) begin : g_entry
        assign ins_entry[f][j] =
            u_dut.g_ins[f].u_queue.mem[(rd + j >= INS_DEPTH) ? rd + j - INS_DEPTH : rd + j];
      end
      assign ins_ptr_ok[f] = rd < INS_DEPTH && wr < INS_DEPTH && fill <= INS_DEPTH &&
          ((wr >= rd) ? wr - rd : wr + INS_DEPTH - rd) == ((fill == INS_DEPTH) ? 0 : fill);
    end

    always_comb begin
      malformed = 1'b0;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        in_flight[f] = '0;
        staged[f] = '0;
      end

      // Wrapper queues
      for (int s = 0; s < NUM_SRC; s++) begin
        if (src_count[s] == 2'd3) malformed = 1'b1;
        if (src_count[s] != 2'd0) begin
          if (32'(src_feed[s]) >= NUM_FEEDS) malformed = 1'b1;
          else in_flight[FEED_IDX_W'(src_feed[s])] = in_flight[FEED_IDX_W'(src_feed[s])] + 1'b1;
        end
        if (src_count[s] == 2'd2) begin
          if (32'(src_feed_next[s]) >= NUM_FEEDS) malformed = 1'b1;
          else
            in_flight[FEED_IDX_W'(src_feed_next[s])] = in_flight[FEED_IDX_W'(src_feed_next[s])] + 1'b1;
        end
        if (s >= NUM_ENGINES && src_count[s] != 2'd0 && 32'(src_feed[s]) != s - NUM_ENGINES)
          malformed = 1'b1;
        if (s >= NUM_ENGINES && src_count[s] == 2'd2 && 32'(src_feed_next[s]) != s - NUM_ENGINES)
          malformed = 1'b1;
      end

      // Result queues
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int j = 0; j < RES_DEPTH; j++) begin
          res_view_t entry;
          entry = res_entry[e][j];
          if (32'(j) < 32'(res_fill[e])) begin
            if (32'(entry.feed) >= NUM_FEEDS || entry.seq != seq_t'(entry.ticket)) malformed = 1'b1;
            else in_flight[FEED_IDX_W'(entry.feed)] = in_flight[FEED_IDX_W'(entry.feed)] + 1'b1;
          end
        end
      end

      // Inserted-record queues
      for (int q = 0; q < NUM_FEEDS; q++) begin
        for (int j = 0; j < INS_DEPTH; j++) begin
          ins_view_t entry;
          entry = ins_entry[q][j];
          if (32'(j) < 32'(ins_fill[q])) begin
            if (entry.seq != seq_t'(entry.ticket)) malformed = 1'b1;
            else in_flight[q] = in_flight[q] + 1'b1;
          end
        end
      end

      // Output register and skid
      if (m_tvalid) begin
        if (32'(out_record.feed) >= NUM_FEEDS) malformed = 1'b1;
        else staged[out_feed] = staged[out_feed] + 1'b1;
      end
      if (skid_valid) begin
        if (32'(skid_record.feed) >= NUM_FEEDS || !m_tvalid) malformed = 1'b1;
        else staged[FEED_IDX_W'(skid_record.feed)] = staged[FEED_IDX_W'(skid_record.feed)] + 1'b1;
      end
    end

    a_well_formed :
    assert property (@(posedge clk) !rst_n || (!malformed && res_ptr_ok == '1 && ins_ptr_ok == '1));

    for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
      ticket_t next_emit;
      ticket_t next_take;
      ticket_t spread;
      logic [7:0] flight;
      logic [1:0] stage;
      logic out_here;
      logic skid_here;

      assign next_emit = emitted[f];
      assign next_take = u_dut.next_ticket[f];
      assign spread = issued[f] - emitted[f];
      assign flight = in_flight[f];
      assign stage = staged[f];
      assign out_here = m_tvalid && 32'(out_record.feed) == f;
      assign skid_here = skid_valid && 32'(skid_record.feed) == f;

      a_flight_count :
      assert property (@(posedge clk) !rst_n || 8'(spread) == flight + 8'(stage));

      a_next_take :
      assert property (@(posedge clk) !rst_n || next_take == next_emit + ticket_t'(stage));

      a_out_next :
      assert property (@(posedge clk) !rst_n || !out_here || out_record.seq == seq_t'(next_emit));

      a_skid_next :
      assert property (@(posedge clk) !rst_n || !skid_here ||
          skid_record.seq == seq_t'(ticket_t'(next_emit + ticket_t'(out_here))));
    end
  end

endmodule
