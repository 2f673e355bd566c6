// Oldest-head selection cover points

module pfh_seq_arb_cover
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC = 9
) (
    input logic clk,
    input logic rst_n,

    input pkt_desc_t               head    [NUM_SRC],
    input logic      [NUM_SRC-1:0] eligible
);

  logic same_cycle;

  // Find two lines offering one unit with headers complete in the same cycle
  always_comb begin
    same_cycle = 1'b0;
    for (int i = 0; i < NUM_SRC; i++) begin
      for (int j = i + 1; j < NUM_SRC; j++) begin
        if (eligible[i] && eligible[j] && (head[i].session == head[j].session) &&
            (head[i].seq == head[j].seq) && (head[i].stamp == head[j].stamp) &&
            (head[i].side_b != head[j].side_b) && !head[i].recovery && !head[j].recovery) begin
          same_cycle = 1'b1;
        end
      end
    end
  end

  c_same_cycle :
  cover property (@(posedge clk) rst_n && same_cycle);

endmodule

bind pfh_seq_arb pfh_seq_arb_cover #(
    .NUM_SRC(NUM_SRC)
) u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .head    (head),
    .eligible(eligible)
);
