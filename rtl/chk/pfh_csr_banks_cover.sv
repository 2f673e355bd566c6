// Microcode bank cover points

module pfh_csr_banks_cover
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    swap_valid,
    input logic  [PROTO_SLOTS-1:0] swap_mask,
    input logic  [  NUM_FEEDS-1:0] pkt_busy,
    input slot_t                   pkt_slot  [NUM_FEEDS]
);

  logic busy_swap;

  // Find a swap of the slot that a packet in a framer is using
  always_comb begin
    busy_swap = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (swap_valid && pkt_busy[f] && swap_mask[pkt_slot[f]]) busy_swap = 1'b1;
    end
  end

  c_swap_busy_feed :
  cover property (@(posedge clk) rst_n && busy_swap);

endmodule

bind pfh_csr_banks pfh_csr_banks_cover #(
    .NUM_FEEDS(NUM_FEEDS)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .swap_valid(swap_valid),
    .swap_mask (swap_mask),
    .pkt_busy  (pkt_busy),
    .pkt_slot  (pkt_slot)
);
