// Carry-save operand reduction

module pfh_fx_csa #(
    parameter int unsigned N = 3,
    parameter int unsigned W = 32
) (
    input  logic [N-1:0][W-1:0] terms,
    output logic [W-1:0]        sum,
    output logic [W-1:0]        carry
);

  localparam int unsigned GROUPS = N / 3;
  localparam int unsigned REST = N % 3;
  localparam int unsigned NEXT_N = 2 * GROUPS + REST;

  if (N == 1) begin : g_one
    assign sum   = terms[0];
    assign carry = '0;
  end else if (N == 2) begin : g_two
    assign sum   = terms[0];
    assign carry = terms[1];
  end else begin : g_layer
    logic [NEXT_N-1:0][W-1:0] next_terms;

    // Compress each group of three into a sum and a shifted carry
    always_comb begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        next_terms[2*g] = terms[3*g] ^ terms[3*g+1] ^ terms[3*g+2];
        next_terms[2*g+1] = ((terms[3*g] & terms[3*g+1]) | (terms[3*g] & terms[3*g+2]) |
                             (terms[3*g+1] & terms[3*g+2])) << 1;
      end
      for (int r = 0; r < int'(REST); r++) begin
        next_terms[2*GROUPS+r] = terms[3*GROUPS+r];
      end
    end

    pfh_fx_csa #(
        .N(NEXT_N),
        .W(W)
    ) u_next (
        .terms(next_terms),
        .sum  (sum),
        .carry(carry)
    );
  end

endmodule
