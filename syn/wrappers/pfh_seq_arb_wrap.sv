// Tracker arbiter synthesis wrapper

module pfh_seq_arb_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    localparam int unsigned NUM_SRC = NUM_LINES + 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  pkt_desc_t [NUM_SRC-1:0]              head,
    input  logic      [NUM_SRC-1:0]              eligible,
    input  seq_t                                 next_seq,
    input  logic                                 new_valid,
    input  session_t                             new_session,
    input  seq_t                                 new_next_seq,
    output logic      [NUM_SRC-1:0][NUM_SRC-1:0] older,
    output logic      [NUM_SRC-1:0][NUM_SRC-1:0] earlier,
    output logic                                 sel_valid,
    output src_t                                 sel_src,
    output pkt_desc_t                            sel_desc,
    output logic      [       31:0]              sel_delta,
    output seq_t                                 sel_ref
);

  pkt_desc_t               head_array   [NUM_SRC];
  logic      [NUM_SRC-1:0] older_array  [NUM_SRC];
  logic      [NUM_SRC-1:0] earlier_array[NUM_SRC];

  // Unpack the source ports
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_source
    assign head_array[source] = head[source];
    assign older[source]      = older_array[source];
    assign earlier[source]    = earlier_array[source];
  end

  pfh_seq_arb #(
      .NUM_SRC(NUM_SRC)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .head        (head_array),
      .eligible    (eligible),
      .next_seq    (next_seq),
      .new_valid   (new_valid),
      .new_session (new_session),
      .new_next_seq(new_next_seq),
      .older       (older_array),
      .earlier     (earlier_array),
      .sel_valid   (sel_valid),
      .sel_src     (sel_src),
      .sel_desc    (sel_desc),
      .sel_delta   (sel_delta),
      .sel_ref     (sel_ref)
  );
endmodule
