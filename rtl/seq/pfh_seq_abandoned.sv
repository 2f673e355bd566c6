// Tracker abandoned ranges

module pfh_seq_abandoned
  import pfh_pkg::*;
#(
    parameter int unsigned RANGES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic set,
    input seq_t set_first,
    input seq_t set_stop,
    input logic clear,

    input logic compare,
    input seq_t cur_a,
    input seq_t cur_b,

    output seq_t newest_first,
    output seq_t newest_stop,
    output logic hit
);

  logic [RANGES-1:0] range_valid;
  seq_t range_first[RANGES];
  seq_t range_stop[RANGES];
  logic [RANGES-1:0] overlap;

  // Push the newest range, forgetting the oldest
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      range_valid <= '0;
      for (int i = 0; i < RANGES; i++) begin
        range_first[i] <= '0;
        range_stop[i]  <= '0;
      end
    end else begin
      if (set) begin
        range_valid <= {range_valid[RANGES-2:0], 1'b1};
        range_first[0] <= set_first;
        range_stop[0] <= set_stop;
        for (int i = 1; i < RANGES; i++) begin
          range_first[i] <= range_first[i-1];
          range_stop[i]  <= range_stop[i-1];
        end
      end
      if (clear) range_valid <= '0;
    end
  end

  assign newest_first = range_first[0];
  assign newest_stop  = range_stop[0];

  // Find ranges that share a unit with the packet
  // A range can span up to 2^63 units, so the packet's first unit is compared with the range's
  // stop only when it lies at or past the range's start, and the packet's stop with the range's
  // start only when it lies before it.
  always_comb begin
    for (int i = 0; i < RANGES; i++) begin
      overlap[i] = range_valid[i] && (seq_before(cur_a, range_first[i]) ?
          seq_before(range_first[i], cur_b) : seq_before(cur_a, range_stop[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (compare) hit <= overlap != '0;
  end

endmodule
