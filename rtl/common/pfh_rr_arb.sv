// Round-robin arbiter

module pfh_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [N-1:0]     request,
    input  logic             advance,
    output logic [N-1:0]     grant,
    output logic [IDX_W-1:0] grant_index,
    output logic             grant_valid
);

  logic [N-1:0] mask;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  assign masked = request & mask;

  // Lowest requester above the last grant, else lowest overall
  always_comb begin
    pick = '0;
    grant_index = '0;
    if (masked != '0) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (masked[i]) begin
          pick = '0;
          pick[i] = 1'b1;
          grant_index = IDX_W'(i);
        end
      end
    end else begin
      for (int i = N - 1; i >= 0; i--) begin
        if (request[i]) begin
          pick = '0;
          pick[i] = 1'b1;
          grant_index = IDX_W'(i);
        end
      end
    end
  end

  assign grant = pick;
  assign grant_valid = (request != '0);

  // Move priority past the granted requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && grant_valid) begin
      for (int i = 0; i < N; i++) begin
        mask[i] <= (i > int'(grant_index));
      end
    end
  end

endmodule
