// Ingress match table

module pfh_match_table
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES = 8,
    parameter int unsigned NUM_FEEDS = FEEDS_MAX
) (
    input logic               clk,
    input logic               rst_n,
          pfh_cfg_if.unit     cfg,
          pfh_match_if.table_ match
);

  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_SIZE = MATCH_ENTRIES / GROUPS;

  typedef struct packed {
    logic  hit;
    feed_t feed;
    logic  side_b;
  } part_t;

  match_entry_t                      entry  [MATCH_ENTRIES];
  logic          [MATCH_ENTRIES-1:0] usable;
  part_t                             part   [    NUM_LINES] [GROUPS];
  part_t                             part_q [    NUM_LINES] [GROUPS];
  logic          [    NUM_LINES-1:0] req_q;
  match_result_t                     result [    NUM_LINES];

  // Write whole entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MATCH_ENTRIES; i++) begin
        entry[i].valid <= 1'b0;
      end
    end else if (cfg.mt_wr_valid) begin
      entry[cfg.mt_wr_index] <= cfg.mt_wr_entry;
    end
  end

  // Entries naming a feed outside the build never hit, so no packet waits for a tracker that is not there
  always_comb begin
    for (int i = 0; i < MATCH_ENTRIES; i++) begin
      usable[i] = entry[i].valid && (int'(entry[i].feed) < NUM_FEEDS);
    end
  end

  // Compare and pick the lowest hit within each group
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int g = 0; g < GROUPS; g++) begin
        part[line][g] = '0;
        for (int k = GROUP_SIZE - 1; k >= 0; k--) begin
          if (usable[g*GROUP_SIZE+k] && (entry[g*GROUP_SIZE+k].group == match.req_group[line])
              && (entry[g*GROUP_SIZE+k].port == match.req_port[line])) begin
            part[line][g].hit = 1'b1;
            part[line][g].feed = entry[g*GROUP_SIZE+k].feed;
            part[line][g].side_b = entry[g*GROUP_SIZE+k].side_b;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= match.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    part_q <= part;
  end

  // Pick the lowest group with a hit
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      result[line] = '0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (part_q[line][g].hit) begin
          result[line].hit = 1'b1;
          result[line].feed = part_q[line][g].feed;
          result[line].side_b = part_q[line][g].side_b;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match.resp_valid <= '0;
    end else begin
      match.resp_valid <= req_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < NUM_LINES; line++) begin
      match.resp[line] <= result[line];
    end
  end

endmodule
