// Record sequencer checker

module pfh_record_seq_chk
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned RES_DEPTH = 4,
    parameter int unsigned INS_DEPTH = 4,
    parameter int unsigned FEED_IDX_W = 2,
    localparam int unsigned NUM_CAND = NUM_ENGINES + NUM_FEEDS,
    localparam int unsigned RES_COUNT_W = $clog2(RES_DEPTH + 1),
    localparam int unsigned INS_COUNT_W = $clog2(INS_DEPTH + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic    [      REC_W-1:0] m_tdata,
    input logic                      m_tvalid,
    input logic                      m_tready,
    input logic                      skid_full,
    input logic    [NUM_ENGINES-1:0] res_push,
    input logic    [  NUM_FEEDS-1:0] ins_push,
    input logic    [RES_COUNT_W-1:0] res_count     [NUM_ENGINES],
    input logic    [INS_COUNT_W-1:0] ins_count     [  NUM_FEEDS],
    input logic    [NUM_ENGINES-1:0] res_head_valid,
    input logic    [  NUM_FEEDS-1:0] ins_head_valid,
    input feed_t                     ins_feed      [  NUM_FEEDS],
    input feed_t                     cand_feed     [   NUM_CAND],
    input ticket_t                   cand_ticket   [   NUM_CAND],
    input ticket_t                   next_ticket   [  NUM_FEEDS],
    input logic    [   NUM_CAND-1:0] eligible,
    input logic    [   NUM_CAND-1:0] grant,
    input logic                      take,
    input logic                      take_drop,
    input logic    [ FEED_IDX_W-1:0] take_feed,
    input ticket_t                   take_ticket,
    input logic    [      REC_W-1:0] take_record
);

  localparam int unsigned HELD_W = 16;

  ticket_t              sent_ticket[NUM_FEEDS];
  logic    [HELD_W-1:0] held;
  logic    [HELD_W-1:0] queued;
  logic    [HELD_W-1:0] arrivals;

  // Output stream rules
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ));

  // One candidate per take
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> $onehot(grant));

  // Records of a feed leave in ticket order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        sent_ticket[feed] <= '0;
      end
    end else if (take) begin
      sent_ticket[take_feed] <= sent_ticket[take_feed] + 1'b1;
    end
  end

  a_ticket_order :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_ticket == sent_ticket[take_feed]);

  // Follow taken records through the output register and skid, in order
  // A dropped take of a disabled feed skips its ticket at the output. Each entry keeps the
  // number of tickets of its feed dropped since the feed's previous record went out.
  logic [REC_W-1:0] taken_record[2];
  ticket_t taken_ticket[2];
  ticket_t taken_skip[2];
  logic [FEED_IDX_W-1:0] taken_feed[2];
  logic [1:0] taken_count;
  ticket_t emitted_ticket[NUM_FEEDS];
  ticket_t dropped_run[NUM_FEEDS];
  logic take_out;
  logic out_fire;

  assign take_out = take && !take_drop;
  assign out_fire = m_tvalid && m_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count <= '0;
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        emitted_ticket[feed] <= '0;
        dropped_run[feed] <= '0;
      end
    end else begin
      taken_count <= taken_count + 2'(take_out) - 2'(out_fire);
      if (take && take_drop) dropped_run[take_feed] <= dropped_run[take_feed] + 1'b1;
      if (take_out) dropped_run[take_feed] <= '0;
      if (out_fire) begin
        taken_record[0] <= taken_record[1];
        taken_ticket[0] <= taken_ticket[1];
        taken_skip[0] <= taken_skip[1];
        taken_feed[0] <= taken_feed[1];
        emitted_ticket[taken_feed[0]] <= taken_ticket[0] + 1'b1;
      end
      if (take_out) begin
        if (taken_count == 2'd0 || (taken_count == 2'd1 && out_fire)) begin
          taken_record[0] <= take_record;
          taken_ticket[0] <= take_ticket;
          taken_skip[0]   <= dropped_run[take_feed];
          taken_feed[0]   <= take_feed;
        end else begin
          taken_record[1] <= take_record;
          taken_ticket[1] <= take_ticket;
          taken_skip[1]   <= dropped_run[take_feed];
          taken_feed[1]   <= take_feed;
        end
      end
    end
  end

  a_out_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_count <= 2'd2 && m_tvalid == (taken_count != 2'd0));

  // Emit each feed's records in ticket order, none twice and none skipped but the dropped ones
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> m_tdata == taken_record[0] &&
      taken_ticket[0] == ticket_t'(emitted_ticket[taken_feed[0]] + taken_skip[0]));

  // Take an eligible head before NUM_CAND takes of others
  for (genvar cand = 0; cand < NUM_CAND; cand++) begin : g_progress
    logic [7:0] passed_over;

    always_ff @(posedge clk) begin
      if (!rst_n || !eligible[cand] || (take && grant[cand])) begin
        passed_over <= '0;
      end else if (take && passed_over != '1) begin
        passed_over <= passed_over + 1'b1;
      end
    end

    a_eligible_taken :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_over) < NUM_CAND);
  end

  // Take a record in the second of two accepting cycles at the latest
  a_take_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tready && eligible != '0 && !take |=> !m_tready || eligible == '0 || take);

  // Queues never overflow, and tickets at the heads stay within half the ticket space
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_res
    a_res_room :
    assert property (@(posedge clk) disable iff (!rst_n) res_count[engine] <= RES_COUNT_W'(RES_DEPTH));

    a_res_window :
    assert property (@(posedge clk) disable iff (!rst_n) res_head_valid[engine] |-> ticket_t'(
        cand_ticket[engine] - next_ticket[FEED_IDX_W'(cand_feed[engine])]
    ) < ticket_t'(1 << (TICKET_W - 1)));
  end

  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_ins
    a_ins_room :
    assert property (@(posedge clk) disable iff (!rst_n) ins_count[feed] <= INS_COUNT_W'(INS_DEPTH));

    a_ins_feed :
    assert property (@(posedge clk) disable iff (!rst_n) ins_push[feed] |-> 32'(ins_feed[feed]) == feed);

    a_ins_window :
    assert property (@(posedge clk) disable iff (!rst_n) ins_head_valid[feed] |-> ticket_t'(
        cand_ticket[NUM_ENGINES+feed] - next_ticket[feed]
    ) < ticket_t'(1 << (TICKET_W - 1)));
  end

  // Nothing lost or duplicated between the inputs and the output
  always_comb begin
    queued   = '0;
    arrivals = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      queued   = queued + HELD_W'(res_count[engine]);
      arrivals = arrivals + HELD_W'(res_push[engine]);
    end
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      queued   = queued + HELD_W'(ins_count[feed]);
      arrivals = arrivals + HELD_W'(ins_push[feed]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + arrivals - HELD_W'(m_tvalid && m_tready) - HELD_W'(take && take_drop);
    end
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held == queued + HELD_W'(m_tvalid) + HELD_W'(
      skid_full
  ));

endmodule

bind pfh_record_seq pfh_record_seq_chk #(
    .NUM_FEEDS  (NUM_FEEDS),
    .NUM_ENGINES(NUM_ENGINES),
    .RES_DEPTH  (RES_DEPTH),
    .INS_DEPTH  (INS_DEPTH),
    .FEED_IDX_W (FEED_IDX_W)
) u_record_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_tdata       (m_tdata),
    .m_tvalid      (m_tvalid),
    .m_tready      (m_tready),
    .skid_full     (u_out.skid_valid),
    .res_push      (res_push),
    .ins_push      (ins_push),
    .res_count     (res_count),
    .ins_count     (ins_count),
    .res_head_valid(res_head_valid),
    .ins_head_valid(ins_head_valid),
    .ins_feed      (ins_feed),
    .cand_feed     (cand_feed),
    .cand_ticket   (cand_ticket),
    .next_ticket   (next_ticket),
    .eligible      (eligible),
    .grant         (grant),
    .take          (take),
    .take_drop     (take_drop),
    .take_feed     (take_feed),
    .take_ticket   (take_ticket),
    .take_record   (take_record)
);
