// Abandoned range synthesis wrapper

module pfh_seq_abandoned_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    // Match the tracker's own range count
    localparam int unsigned RANGES = 8
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    input  logic set,
    input  seq_t set_first,
    input  seq_t set_stop,
    input  logic clear,
    input  logic compare,
    input  seq_t cur_a,
    input  seq_t cur_b,
    output seq_t newest_first,
    output seq_t newest_stop,
    output logic hit
);

  pfh_seq_abandoned #(
      .RANGES(RANGES)
  ) u_abandoned (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .set         (set),
      .set_first   (set_first),
      .set_stop    (set_stop),
      .clear       (clear),
      .compare     (compare),
      .cur_a       (cur_a),
      .cur_b       (cur_b),
      .newest_first(newest_first),
      .newest_stop (newest_stop),
      .hit         (hit)
  );
endmodule
