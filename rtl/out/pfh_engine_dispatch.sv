// Engine dispatch

module pfh_engine_dispatch
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4
) (
    input logic                clk,
    input logic                rst_n,
          pfh_msg_if.dst       in    [  NUM_FEEDS],
          pfh_msg_if.src       out   [NUM_ENGINES],
          pfh_status_if.reader status
);

  // A feed that has waited AGE_LIMIT cycles goes ahead of both classes, and aged feeds take turns by
  // the round-robin pointer alone. A waiting feed is therefore handed to an engine within AGE_LIMIT
  // cycles plus NUM_FEEDS cycles in which an engine is free.
  localparam int unsigned AGE_LIMIT = 16;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam int unsigned ENGINE_CNT_W = $clog2(NUM_ENGINES + 1);
  localparam int unsigned FEED_CNT_W = $clog2(NUM_FEEDS + 1);
  localparam int unsigned KEY_W = 2 + FEED_IDX_W;

  // Input skid entries, bypassed while empty
  logic      [   NUM_FEEDS-1:0] skid_valid;
  msg_meta_t                    skid_meta  [  NUM_FEEDS];
  logic      [      MSG_DW-1:0] skid_data  [  NUM_FEEDS];
  logic      [   NUM_FEEDS-1:0] request;
  msg_meta_t                    head_meta  [  NUM_FEEDS];
  logic      [      MSG_DW-1:0] head_data  [  NUM_FEEDS];

  // Arbitration
  logic      [       AGE_W-1:0] age        [  NUM_FEEDS];
  logic      [  FEED_IDX_W-1:0] rr_pointer;
  logic      [       KEY_W-1:0] order_key  [  NUM_FEEDS];
  logic      [  FEED_CNT_W-1:0] rank       [  NUM_FEEDS];
  logic      [ NUM_ENGINES-1:0] free;
  logic      [ENGINE_CNT_W-1:0] free_rank  [NUM_ENGINES];
  logic      [   NUM_FEEDS-1:0] select     [NUM_ENGINES];
  logic      [   NUM_FEEDS-1:0] granted;

  // Engine registers
  logic      [ NUM_ENGINES-1:0] out_valid;
  msg_meta_t                    out_meta   [NUM_ENGINES];
  logic      [      MSG_DW-1:0] out_data   [NUM_ENGINES];
  logic      [ NUM_ENGINES-1:0] out_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Handshakes are read by the bound checker only
  logic      [   NUM_FEEDS-1:0] in_fire;
  logic      [ NUM_ENGINES-1:0] out_fire;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the head of each feed from its skid entry or straight from the framer
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign in[feed].ready  = rst_n && !skid_valid[feed];
    assign request[feed]   = skid_valid[feed] || in[feed].valid;
    assign head_meta[feed] = skid_valid[feed] ? skid_meta[feed] : in[feed].meta;
    assign head_data[feed] = skid_valid[feed] ? skid_data[feed] : in[feed].data;
    assign in_fire[feed]   = in[feed].valid && in[feed].ready;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        skid_valid[feed] <= 1'b0;
      end else if (granted[feed]) begin
        skid_valid[feed] <= 1'b0;
      end else if (in[feed].valid && in[feed].ready) begin
        skid_valid[feed] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (in[feed].valid && in[feed].ready && !granted[feed]) begin
        skid_meta[feed] <= in[feed].meta;
        skid_data[feed] <= in[feed].data;
      end
    end
  end

  // Engine registers free this cycle
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_free
    assign out_ready[engine] = out[engine].ready;
    assign free[engine]      = !out_valid[engine] || out_ready[engine];
    assign out_fire[engine]  = out_valid[engine] && out_ready[engine];
  end

  // Order feeds: aged first, then direct mode without backlog, then the rest, round robin inside
  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      logic [FEED_IDX_W-1:0] distance;
      logic                  aged;
      logic                  priority_feed;
      aged = (age[feed] >= AGE_W'(AGE_LIMIT));
      priority_feed = status.feed_direct[feed] && !status.feed_backlog[feed];
      if (FEED_IDX_W'(feed) >= rr_pointer) begin
        distance = FEED_IDX_W'(feed) - rr_pointer;
      end else begin
        distance = FEED_IDX_W'(feed + NUM_FEEDS) - rr_pointer;
      end
      // Aged feeds ignore the class, or a busy direct feed could keep one of them waiting
      order_key[feed] = {!aged, !aged && !priority_feed, distance};
    end
  end

  // Rank each requesting feed among the requesters ahead of it
  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      rank[feed] = '0;
      for (int other = 0; other < NUM_FEEDS; other++) begin
        if ((other != feed) && request[other] && (order_key[other] < order_key[feed])) begin
          rank[feed] = rank[feed] + 1'b1;
        end
      end
    end
  end

  // Give the k-th feed in order to the k-th free engine
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      free_rank[engine] = '0;
      for (int lower = 0; lower < engine; lower++) begin
        free_rank[engine] = free_rank[engine] + ENGINE_CNT_W'(free[lower]);
      end
    end
    granted = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        select[engine][feed] = free[engine] && request[feed]
            && (32'(rank[feed]) == 32'(free_rank[engine]));
        granted[feed] = granted[feed] | select[engine][feed];
      end
    end
  end

  // Load engine registers
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_out
    msg_meta_t              pick_meta;
    logic      [MSG_DW-1:0] pick_data;

    always_comb begin
      pick_meta = head_meta[0];
      pick_data = head_data[0];
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        if (select[engine][feed]) begin
          pick_meta = head_meta[feed];
          pick_data = head_data[feed];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[engine] <= 1'b0;
      end else if (free[engine]) begin
        out_valid[engine] <= |select[engine];
      end
    end

    always_ff @(posedge clk) begin
      if (free[engine] && (|select[engine])) begin
        out_meta[engine] <= pick_meta;
        out_data[engine] <= pick_data;
      end
    end

    assign out[engine].valid = out_valid[engine];
    assign out[engine].meta  = out_meta[engine];
    assign out[engine].data  = out_data[engine];
  end

  // Age waiting feeds and rotate the round-robin start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_pointer <= '0;
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        age[feed] <= '0;
      end
    end else begin
      if (|granted) begin
        rr_pointer <= (32'(rr_pointer) == NUM_FEEDS - 1) ? '0 : rr_pointer + 1'b1;
      end
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        if (granted[feed] || !request[feed]) begin
          age[feed] <= '0;
        end else if (age[feed] != AGE_W'(AGE_LIMIT)) begin
          age[feed] <= age[feed] + 1'b1;
        end
      end
    end
  end

endmodule
