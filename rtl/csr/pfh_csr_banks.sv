// Microcode bank selection and use

module pfh_csr_banks
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned INFLIGHT_W  = 10
) (
    input logic clk,
    input logic rst_n,

    // Swap request, already checked against busy
    input  logic                   swap_valid,
    input  logic [PROTO_SLOTS-1:0] swap_mask,
    output logic [PROTO_SLOTS-1:0] active_bank,
    output logic [PROTO_SLOTS-1:0] shadow_busy,

    // Packets in the framers
    input logic  [NUM_FEEDS-1:0] pkt_busy,
    input slot_t                 pkt_slot[NUM_FEEDS],
    input logic  [NUM_FEEDS-1:0] pkt_bank,

    // Messages issued and completed
    input logic  [  NUM_FEEDS-1:0] issue_valid,
    input slot_t                   issue_slot [  NUM_FEEDS],
    input logic  [  NUM_FEEDS-1:0] issue_bank,
    input logic  [NUM_ENGINES-1:0] done_valid,
    input slot_t                   done_slot  [NUM_ENGINES],
    input logic  [NUM_ENGINES-1:0] done_bank
);

  localparam int unsigned ISSUE_W = $clog2(NUM_FEEDS + 1);
  localparam int unsigned DONE_W = $clog2(NUM_ENGINES + 1);

  logic [INFLIGHT_W-1:0] inflight[PROTO_SLOTS][2];
  logic [   ISSUE_W-1:0] issued  [PROTO_SLOTS][2];
  logic [    DONE_W-1:0] finished[PROTO_SLOTS][2];

  // Count issues and completions per slot and bank
  always_comb begin
    for (int s = 0; s < PROTO_SLOTS; s++) begin
      for (int b = 0; b < 2; b++) begin
        issued[s][b]   = '0;
        finished[s][b] = '0;
        for (int f = 0; f < NUM_FEEDS; f++) begin
          if (issue_valid[f] && issue_slot[f] == SLOT_W'(s) && issue_bank[f] == b[0]) begin
            issued[s][b] = issued[s][b] + 1'b1;
          end
        end
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (done_valid[e] && done_slot[e] == SLOT_W'(s) && done_bank[e] == b[0]) begin
            finished[s][b] = finished[s][b] + 1'b1;
          end
        end
      end
    end
  end

  // Track messages in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < PROTO_SLOTS; s++) begin
        inflight[s][0] <= '0;
        inflight[s][1] <= '0;
      end
    end else begin
      for (int s = 0; s < PROTO_SLOTS; s++) begin
        for (int b = 0; b < 2; b++) begin
          inflight[s][b] <= inflight[s][b] + INFLIGHT_W'(issued[s][b]) -
              INFLIGHT_W'(finished[s][b]);
        end
      end
    end
  end

  // Flip the named slots
  always_ff @(posedge clk) begin
    if (!rst_n) active_bank <= '0;
    else if (swap_valid) active_bank <= active_bank ^ swap_mask;
  end

  // Mark a shadow bank busy while a packet or a message still uses it
  always_comb begin
    for (int s = 0; s < PROTO_SLOTS; s++) begin
      shadow_busy[s] = (inflight[s][!active_bank[s]] != '0);
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (pkt_busy[f] && pkt_slot[f] == SLOT_W'(s) && pkt_bank[f] != active_bank[s]) begin
          shadow_busy[s] = 1'b1;
        end
        if (issue_valid[f] && issue_slot[f] == SLOT_W'(s) && issue_bank[f] != active_bank[s]) begin
          shadow_busy[s] = 1'b1;
        end
      end
    end
  end

endmodule
