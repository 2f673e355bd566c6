// Engine dispatch checker

module pfh_engine_dispatch_chk
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned AGE_LIMIT   = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic      [  NUM_FEEDS-1:0] in_fire,
    input logic      [NUM_ENGINES-1:0] out_fire,
    input logic      [  NUM_FEEDS-1:0] request,
    input logic      [  NUM_FEEDS-1:0] granted,
    input logic      [  NUM_FEEDS-1:0] skid_valid,
    input logic      [NUM_ENGINES-1:0] free,
    input logic      [NUM_ENGINES-1:0] out_valid,
    input logic      [NUM_ENGINES-1:0] out_ready,
    input msg_meta_t                   head_meta [  NUM_FEEDS],
    input msg_meta_t                   out_meta  [NUM_ENGINES],
    input logic      [     MSG_DW-1:0] out_data  [NUM_ENGINES]
);

  localparam int unsigned HELD_W = 8;
  localparam int unsigned WAIT_W = 16;

  logic    [   HELD_W-1:0] held;
  logic    [   HELD_W-1:0] occupancy;
  logic    [   HELD_W-1:0] arrivals;
  logic    [   HELD_W-1:0] departures;
  logic    [NUM_FEEDS-1:0] sent_any;
  ticket_t                 sent_ticket[NUM_FEEDS];
  logic    [   WAIT_W-1:0] wait_cycles[NUM_FEEDS];

  // Engine registers hold until taken
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    logic                   stalled;
    msg_meta_t              held_meta;
    logic      [MSG_DW-1:0] held_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stalled <= 1'b0;
      end else begin
        stalled <= out_valid[engine] && !out_ready[engine];
      end
      held_meta <= out_meta[engine];
      held_data <= out_data[engine];
    end

    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n) stalled |-> out_valid[engine]
        && (out_meta[engine] == held_meta) && (out_data[engine] == held_data));
  end

  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    // A grant always takes a waiting message
    a_grant_request :
    assert property (@(posedge clk) disable iff (!rst_n) granted[feed] |-> request[feed]);

    // Messages of a feed leave in ticket order
    a_feed_order :
    assert property (@(posedge clk) disable iff (!rst_n) granted[feed] && sent_any[feed] |-> ticket_t'(
        head_meta[feed].ticket - sent_ticket[feed]
    ) != '0 && ticket_t'(
        head_meta[feed].ticket - sent_ticket[feed]
    ) < ticket_t'(1 << (TICKET_W - 1)));

    // No feed waits past the aging bound while an engine is free
    a_no_starve :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[feed] <= WAIT_W'(
        AGE_LIMIT + NUM_FEEDS
    ));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_any[feed]    <= 1'b0;
        sent_ticket[feed] <= '0;
        wait_cycles[feed] <= '0;
      end else begin
        if (granted[feed]) begin
          sent_any[feed]    <= 1'b1;
          sent_ticket[feed] <= head_meta[feed].ticket;
        end
        if (granted[feed] || !request[feed]) begin
          wait_cycles[feed] <= '0;
        end else if (|free) begin
          wait_cycles[feed] <= wait_cycles[feed] + 1'b1;
        end
      end
    end
  end

  // Nothing lost or duplicated
  always_comb begin
    occupancy  = '0;
    arrivals   = '0;
    departures = '0;
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      occupancy = occupancy + HELD_W'(skid_valid[feed]);
      arrivals  = arrivals + HELD_W'(in_fire[feed]);
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      occupancy  = occupancy + HELD_W'(out_valid[engine]);
      departures = departures + HELD_W'(out_fire[engine]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + arrivals - departures;
    end
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held == occupancy);

endmodule

bind pfh_engine_dispatch pfh_engine_dispatch_chk #(
    .NUM_FEEDS  (NUM_FEEDS),
    .NUM_ENGINES(NUM_ENGINES),
    .AGE_LIMIT  (AGE_LIMIT)
) u_engine_dispatch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_fire   (in_fire),
    .out_fire  (out_fire),
    .request   (request),
    .granted   (granted),
    .skid_valid(skid_valid),
    .free      (free),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .head_meta (head_meta),
    .out_meta  (out_meta),
    .out_data  (out_data)
);
