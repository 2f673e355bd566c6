// Oldest-head selection for one feed

module pfh_seq_arb
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC = 9
) (
    input logic clk,
    input logic rst_n,

    input pkt_desc_t               head    [NUM_SRC],
    input logic      [NUM_SRC-1:0] eligible,

    // Extension references
    input seq_t     next_seq,
    input logic     new_valid,
    input session_t new_session,
    input seq_t     new_next_seq,

    // Registered header age, row older than or tied below column
    output logic [NUM_SRC-1:0] older  [NUM_SRC],
    // Registered header age, row stamped strictly before column
    output logic [NUM_SRC-1:0] earlier[NUM_SRC],

    // Registered winner
    output logic             sel_valid,
    output src_t             sel_src,
    output pkt_desc_t        sel_desc,
    output logic      [31:0] sel_delta,
    output seq_t             sel_ref
);

  localparam int unsigned SRC_POS_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;

  logic [  NUM_SRC-1:0] older_q   [NUM_SRC];
  logic [  NUM_SRC-1:0] earlier_q [NUM_SRC];
  logic [  NUM_SRC-1:0] win;
  logic [  NUM_SRC-1:0] use_new;
  logic [         31:0] delta     [NUM_SRC];
  src_t                 win_src;
  logic [SRC_POS_W-1:0] win_pos;
  logic                 win_valid;

  // Pairwise header age, ties to the lower source
  // Each pair shares one subtraction. The upper source's terms read the negated difference, which
  // is positive exactly when the difference is negative and not the most negative value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        older_q[i]   <= '0;
        earlier_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_SRC; i++) begin
        older_q[i][i]   <= 1'b1;
        earlier_q[i][i] <= 1'b0;
        for (int j = i + 1; j < NUM_SRC; j++) begin
          cyc_t diff;
          logic ahead;
          logic behind;
          diff   = head[j].stamp - head[i].stamp;
          ahead  = !diff[CYC_W-1] && (diff != '0);
          behind = diff[CYC_W-1] && (diff != {1'b1, {(CYC_W - 1) {1'b0}}});
          older_q[i][j]   <= !diff[CYC_W-1];
          earlier_q[i][j] <= ahead;
          older_q[j][i]   <= behind;
          earlier_q[j][i] <= behind;
        end
      end
    end
  end

  // Pick the eligible head older than every other eligible head
  always_comb begin
    win_valid = 1'b0;
    win_src   = '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      win[i] = eligible[i] && ((older_q[i] | ~eligible) == '1);
    end
    for (int i = NUM_SRC - 1; i >= 0; i--) begin
      if (win[i]) begin
        win_valid = 1'b1;
        win_src   = src_t'(i);
      end
    end
  end

  // Difference of each wire sequence to its reference
  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) begin
      use_new[i] = new_valid && (head[i].session == new_session);
      delta[i]   = head[i].seq[31:0] - (use_new[i] ? new_next_seq[31:0] : next_seq[31:0]);
    end
  end

  assign win_pos = SRC_POS_W'(win_src);
  assign older   = older_q;
  assign earlier = earlier_q;

  // Register the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_src   <= '0;
    end else begin
      sel_valid <= win_valid;
      sel_src   <= win_src;
    end
  end

  always_ff @(posedge clk) begin
    sel_desc  <= head[win_pos];
    sel_delta <= delta[win_pos];
    sel_ref   <= use_new[win_pos] ? new_next_seq : next_seq;
  end

endmodule
