// Source and feed event counters

module pfh_counters
  import pfh_pkg::*;
#(
    parameter  int unsigned NUM_LINES = 8,
    parameter  int unsigned NUM_FEEDS = 4,
    localparam int unsigned NUM_SRC   = NUM_LINES + 1
) (
    input logic clk,
    input logic rst_n,

    pfh_cnt_if.counters cnt,

    // Read port, value two cycles after the request
    input  logic                  rd_valid,
    input  logic                  rd_feed,
    input  logic      [SRC_W-1:0] rd_index,
    input  cnt_kind_e             rd_kind,
    output logic                  rd_value_valid,
    output logic      [CNT_W-1:0] rd_value
);

  // Counter halves, the upper half one cycle behind its carry
  localparam int unsigned LO_W = CNT_W / 2;
  localparam int unsigned HI_W = CNT_W - LO_W;
  localparam int unsigned INC_W = $clog2(NUM_FEEDS + 2);

  // Kinds a source keeps
  localparam cnt_evt_t SRC_KEPT = 8'b0111_0011;

  // Registered events
  cnt_evt_t             src_ingress_q [  NUM_SRC];
  cnt_evt_t             feed_tracker_q[NUM_FEEDS];
  cnt_evt_t             src_tracker_q [NUM_FEEDS];
  src_t                 tracker_src_q [NUM_FEEDS];
  cnt_evt_t             feed_output_q [NUM_FEEDS];

  // Counter state
  logic     [ LO_W-1:0] src_lo        [  NUM_SRC] [CNT_KINDS];
  logic     [ HI_W-1:0] src_hi        [  NUM_SRC] [CNT_KINDS];
  logic                 src_carry     [  NUM_SRC] [CNT_KINDS];
  logic     [ LO_W-1:0] feed_lo       [NUM_FEEDS] [CNT_KINDS];
  logic     [ HI_W-1:0] feed_hi       [NUM_FEEDS] [CNT_KINDS];
  logic                 feed_carry    [NUM_FEEDS] [CNT_KINDS];

  // Increments
  logic     [INC_W-1:0] src_inc       [  NUM_SRC] [CNT_KINDS];
  logic     [INC_W-1:0] feed_inc      [NUM_FEEDS] [CNT_KINDS];

  // Read pipeline
  logic                 sel_valid;
  logic     [ LO_W-1:0] sel_lo;
  logic     [ HI_W-1:0] sel_hi;
  logic                 sel_carry;

  // Capture events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SRC; s++) src_ingress_q[s] <= '0;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        feed_tracker_q[f] <= '0;
        src_tracker_q[f]  <= '0;
        tracker_src_q[f]  <= '0;
        feed_output_q[f]  <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SRC; s++) src_ingress_q[s] <= cnt.src_ingress[s] & SRC_KEPT;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        feed_tracker_q[f] <= cnt.feed_tracker[f];
        src_tracker_q[f]  <= cnt.src_tracker[f] & SRC_KEPT;
        tracker_src_q[f]  <= cnt.tracker_src[f];
        feed_output_q[f]  <= cnt.feed_output[f];
      end
    end
  end

  // Sum coinciding events of each counter
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int k = 0; k < CNT_KINDS; k++) begin
        src_inc[s][k] = INC_W'(src_ingress_q[s][k]);
        for (int f = 0; f < NUM_FEEDS; f++) begin
          if (tracker_src_q[f] == SRC_W'(s)) begin
            src_inc[s][k] = src_inc[s][k] + INC_W'(src_tracker_q[f][k]);
          end
        end
      end
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      for (int k = 0; k < CNT_KINDS; k++) begin
        feed_inc[f][k] = INC_W'(feed_tracker_q[f][k]) + INC_W'(feed_output_q[f][k]);
      end
    end
  end

  // Add to the lower half, carry into the upper half a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        for (int k = 0; k < CNT_KINDS; k++) begin
          src_lo[s][k] <= '0;
          src_hi[s][k] <= '0;
          src_carry[s][k] <= 1'b0;
        end
      end
      for (int f = 0; f < NUM_FEEDS; f++) begin
        for (int k = 0; k < CNT_KINDS; k++) begin
          feed_lo[f][k] <= '0;
          feed_hi[f][k] <= '0;
          feed_carry[f][k] <= 1'b0;
        end
      end
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        for (int k = 0; k < CNT_KINDS; k++) begin
          if (SRC_KEPT[k]) begin
            {src_carry[s][k], src_lo[s][k]} <= {1'b0, src_lo[s][k]} + (LO_W + 1)'(src_inc[s][k]);
            src_hi[s][k] <= src_hi[s][k] + HI_W'(src_carry[s][k]);
          end else begin
            src_lo[s][k] <= '0;
            src_hi[s][k] <= '0;
            src_carry[s][k] <= 1'b0;
          end
        end
      end
      for (int f = 0; f < NUM_FEEDS; f++) begin
        for (int k = 0; k < CNT_KINDS; k++) begin
          {feed_carry[f][k], feed_lo[f][k]} <= {1'b0, feed_lo[f][k]} + (LO_W + 1)'(feed_inc[f][k]);
          feed_hi[f][k] <= feed_hi[f][k] + HI_W'(feed_carry[f][k]);
        end
      end
    end
  end

  // Select the counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_lo    <= '0;
      sel_hi    <= '0;
      sel_carry <= 1'b0;
    end else begin
      sel_valid <= rd_valid;
      if (rd_valid) begin
        sel_lo    <= '0;
        sel_hi    <= '0;
        sel_carry <= 1'b0;
        if (rd_feed) begin
          for (int f = 0; f < NUM_FEEDS; f++) begin
            if (rd_index == SRC_W'(f)) begin
              sel_lo    <= feed_lo[f][rd_kind];
              sel_hi    <= feed_hi[f][rd_kind];
              sel_carry <= feed_carry[f][rd_kind];
            end
          end
        end else begin
          for (int s = 0; s < NUM_SRC; s++) begin
            if (rd_index == SRC_W'(s)) begin
              sel_lo    <= src_lo[s][rd_kind];
              sel_hi    <= src_hi[s][rd_kind];
              sel_carry <= src_carry[s][rd_kind];
            end
          end
        end
      end
    end
  end

  // Fold the pending carry into the value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_value_valid <= 1'b0;
      rd_value       <= '0;
    end else begin
      rd_value_valid <= sel_valid;
      if (sel_valid) rd_value <= {sel_hi + HI_W'(sel_carry), sel_lo};
    end
  end

endmodule
