// Record sequencer

module pfh_record_seq
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned RES_DEPTH   = 3,
    parameter int unsigned INS_DEPTH   = 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
           pfh_cfg_if.unit                     cfg,
           pfh_res_if.dst                      res     [NUM_ENGINES],
           pfh_ins_if.dst                      ins     [  NUM_FEEDS],
    output logic                   [REC_W-1:0] m_tdata,
    output logic                               m_tvalid,
    input  logic                               m_tready,
           pfh_cnt_if.output_                  cnt,
           pfh_flush_if.record_seq             flush   [  NUM_FEEDS]
);

  // Queue sizing
  //
  // A record holds its ticket from the framer until it leaves here. Per feed that is at most the
  // framer's two output registers, the dispatch skid and engine registers (1 + NUM_ENGINES), what
  // each engine holds (ENGINE_HELD, taken as twice its four result contexts), and these queues.
  // With the large build this is 2 + 5 + 4 * 8 + 4 * RES_DEPTH + INS_DEPTH = 53 tickets, below
  // 2^(TICKET_W-1) = 128, so the equality match on a wrapping ticket never sees two records of one
  // feed with the same value. The bound checker asserts the distance at every queue head.
  localparam int unsigned ENGINE_HELD = 8;
  localparam int unsigned IN_FLIGHT_MAX = 2 + 1 + NUM_ENGINES + NUM_ENGINES * ENGINE_HELD
      + NUM_ENGINES * RES_DEPTH + INS_DEPTH;
  localparam int unsigned NUM_CAND = NUM_ENGINES + NUM_FEEDS;
  localparam int unsigned CAND_W = (NUM_CAND > 1) ? $clog2(NUM_CAND) : 1;
  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam int unsigned RES_COUNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned INS_COUNT_W = $clog2(INS_DEPTH + 1);

  if (IN_FLIGHT_MAX >= (1 << (TICKET_W - 1))) begin : g_ticket_bound
    $error("tickets in flight per feed can reach 2^(TICKET_W-1)");
  end

  // Queue entries hold only the record fields that leave, stamped on the way in
  typedef struct packed {
    feed_t             feed;
    ticket_t           ticket;
    rec_kind_e         kind;
    flags_t            flags;
    logic [3:0]        source;
    slot_t             slot;
    logic [7:0]        msg_type;
    logic [7:0]        action;
    idx_t              index;
    seq_t              seq;
    time_t             ingress_time;
    logic [BODY_W-1:0] body;
  } res_entry_t;

  typedef struct packed {
    ticket_t     ticket;
    rec_kind_e   kind;
    flags_t      flags;
    logic [3:0]  source;
    slot_t       slot;
    idx_t        index;
    seq_t        seq;
    time_t       ingress_time;
    logic [63:0] body_low;
    logic [63:0] body_high;
  } ins_entry_t;

  localparam int unsigned RES_W = $bits(res_entry_t);
  localparam int unsigned INS_W = $bits(ins_entry_t);

  res_entry_t                   res_head       [NUM_ENGINES];
  logic       [NUM_ENGINES-1:0] res_head_valid;
  logic       [NUM_ENGINES-1:0] res_pop;
  logic       [NUM_ENGINES-1:0] res_room;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue fill levels and the feed of an arriving inserted record are read by the bound checker only
  logic       [RES_COUNT_W-1:0] res_count      [NUM_ENGINES];
  logic       [INS_COUNT_W-1:0] ins_count      [  NUM_FEEDS];
  logic       [NUM_ENGINES-1:0] res_push;
  logic       [  NUM_FEEDS-1:0] ins_push;
  feed_t                        ins_feed       [  NUM_FEEDS];
  /* verilator lint_on UNUSEDSIGNAL */
  ins_entry_t                   ins_head       [  NUM_FEEDS];
  logic       [  NUM_FEEDS-1:0] ins_head_valid;
  logic       [  NUM_FEEDS-1:0] ins_pop;
  logic       [  NUM_FEEDS-1:0] ins_room;

  ticket_t                      next_ticket    [  NUM_FEEDS];
  logic       [   NUM_CAND-1:0] eligible;
  feed_t                        cand_feed      [   NUM_CAND];
  ticket_t                      cand_ticket    [   NUM_CAND];
  record_t                      cand_record    [   NUM_CAND];
  logic       [   NUM_CAND-1:0] grant;
  logic       [     CAND_W-1:0] grant_index;
  logic                         grant_valid;
  logic                         take;
  logic                         take_drop;
  logic       [ FEED_IDX_W-1:0] take_feed;
  ticket_t                      take_ticket;
  record_t                      take_record;
  logic                         out_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the kind and feed of a leaving record are counted
  record_t                      out_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         out_fire;

  // Stamp an engine result
  function automatic res_entry_t stamp_result(eng_result_t result);
    res_entry_t entry;
    entry                         = '0;
    entry.feed                    = result.meta.feed;
    entry.ticket                  = result.meta.ticket;
    entry.kind                    = result.kind;
    entry.flags                   = result.meta.flags;
    entry.flags[FLAG_FIELD_ERROR] = result.meta.flags[FLAG_FIELD_ERROR] | result.field_error;
    entry.source                  = result.meta.source;
    entry.slot                    = result.meta.slot;
    entry.msg_type                = result.msg_type;
    entry.action                  = result.action;
    entry.seq                     = result.meta.seq;
    entry.ingress_time            = result.meta.ingress_time;
    if (result.kind == REC_MESSAGE) begin
      entry.index = result.meta.index;
      entry.body  = result.body;
    end else begin
      entry.index = result.cause;
    end
    return entry;
  endfunction

  // Stamp an inserted record. A session record carries the old session ID in rec.count and the
  // new one in rec.aux, every other kind its first unit and unit count in rec.first and rec.count.
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue gives the feed, and the cause already sits in the index
  function automatic ins_entry_t stamp_inserted(ins_meta_t meta);
    /* verilator lint_on UNUSEDSIGNAL */
    ins_entry_t entry;
    entry.ticket       = meta.ticket;
    entry.kind         = meta.rec.kind;
    entry.flags        = meta.flags;
    entry.source       = meta.source;
    entry.slot         = meta.slot;
    entry.index        = meta.index;
    entry.seq          = meta.seq;
    entry.ingress_time = meta.ingress_time;
    if (meta.rec.kind == REC_SESSION) begin
      entry.body_low  = meta.rec.count;
      entry.body_high = meta.rec.aux;
    end else begin
      entry.body_low  = meta.rec.first;
      entry.body_high = meta.rec.count;
    end
    return entry;
  endfunction

  // Build the record of a queue head
  /* verilator lint_off UNUSEDSIGNAL */
  // The ticket was matched before the record is built
  function automatic record_t result_record(res_entry_t entry);
    record_t record;
    record              = '0;
    record.kind         = entry.kind;
    record.flags        = entry.flags;
    record.feed         = 4'(entry.feed);
    record.source       = entry.source;
    record.slot         = entry.slot;
    record.msg_type     = entry.msg_type;
    record.action       = entry.action;
    record.index        = entry.index;
    record.seq          = entry.seq;
    record.ingress_time = entry.ingress_time;
    record.body         = entry.body;
    return record;
  endfunction

  function automatic record_t inserted_record(ins_entry_t entry, feed_t feed);
    record_t record;
    record              = '0;
    record.kind         = entry.kind;
    record.flags        = entry.flags;
    record.feed         = 4'(feed);
    record.source       = entry.source;
    record.slot         = entry.slot;
    record.index        = entry.index;
    record.seq          = entry.seq;
    record.ingress_time = entry.ingress_time;
    record.body[63:0]   = entry.body_low;
    record.body[127:64] = entry.body_high;
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take nothing in the cycle after reset
  // The readies follow a register of the reset, so that rst_n reaches no output port.
  logic running;

  always_ff @(posedge clk) begin
    running <= rst_n;
  end

  // Engine output queues
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_res
    pfh_fifo #(
        .WIDTH(RES_W),
        .DEPTH(RES_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (res_push[engine]),
        .in_ready (res_room[engine]),
        .in_data  (stamp_result(res[engine].result)),
        .out_valid(res_head_valid[engine]),
        .out_ready(res_pop[engine]),
        .out_data (res_head[engine]),
        .count    (res_count[engine])
    );

    assign cand_feed[engine]   = res_head[engine].feed;
    assign cand_ticket[engine] = res_head[engine].ticket;
    assign cand_record[engine] = result_record(res_head[engine]);
    assign res[engine].ready   = running && res_room[engine];
    assign res_pop[engine]     = take && grant[engine];
    assign res_push[engine]    = res[engine].valid && res[engine].ready;
  end

  // Inserted-record queues
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_ins
    pfh_fifo #(
        .WIDTH(INS_W),
        .DEPTH(INS_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ins_push[feed]),
        .in_ready (ins_room[feed]),
        .in_data  (stamp_inserted(ins[feed].meta)),
        .out_valid(ins_head_valid[feed]),
        .out_ready(ins_pop[feed]),
        .out_data (ins_head[feed]),
        .count    (ins_count[feed])
    );

    assign cand_feed[NUM_ENGINES+feed]   = feed_t'(feed);
    assign cand_ticket[NUM_ENGINES+feed] = ins_head[feed].ticket;
    assign cand_record[NUM_ENGINES+feed] = inserted_record(ins_head[feed], feed_t'(feed));
    assign ins[feed].ready               = running && ins_room[feed];
    assign ins_pop[feed]                 = take && grant[NUM_ENGINES+feed];
    assign ins_push[feed]                = ins[feed].valid && ins[feed].ready;
    assign ins_feed[feed]                = ins[feed].meta.feed;
  end

  // Match each head against its feed's next ticket
  always_comb begin
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      eligible[cand] = 1'b0;
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      eligible[engine] = res_head_valid[engine]
          && (cand_ticket[engine] == next_ticket[FEED_IDX_W'(cand_feed[engine])]);
    end
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      eligible[NUM_ENGINES+feed] = ins_head_valid[feed]
          && (cand_ticket[NUM_ENGINES+feed] == next_ticket[feed]);
    end
  end

  // Pick one eligible record
  pfh_rr_arb #(
      .N(NUM_CAND)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (take),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Drop the records of a disabled feed here, without waiting for the output
  assign take_drop   = !cfg.feed[take_feed].enable;
  assign take        = grant_valid && (out_ready || take_drop);
  assign take_feed   = FEED_IDX_W'(cand_feed[grant_index]);
  assign take_ticket = cand_ticket[grant_index];
  assign take_record = cand_record[grant_index];

  // Advance the ticket of the feed that sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        next_ticket[feed] <= '0;
      end
    end else if (take) begin
      next_ticket[take_feed] <= take_ticket + 1'b1;
    end
  end

  // Output register with a skid entry, so that m_tready reaches no queue
  pfh_skid #(
      .WIDTH(REC_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid && !take_drop),
      .in_ready (out_ready),
      .in_data  (take_record),
      .out_valid(m_tvalid),
      .out_ready(m_tready),
      .out_data (m_tdata)
  );

  // Report the next ticket of each feed
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_flush
    assign flush[feed].output_ticket = next_ticket[feed];
  end

  // Count gap and error records as they leave
  assign out_record = m_tdata;
  assign out_fire   = m_tvalid && m_tready;

  // Register the count events, so that m_tready reaches no output port
  always_ff @(posedge clk) begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      cnt.feed_output[feed] <= '0;
      if (rst_n && out_fire && (out_record.feed == 4'(feed))) begin
        cnt.feed_output[feed][CNT_GAPS] <= (out_record.kind == REC_GAP)
            || (out_record.kind == REC_ABANDON);
        cnt.feed_output[feed][CNT_ERRORS] <= (out_record.kind == REC_ERROR);
      end
    end
  end

endmodule
