// Round-robin arbiter checker

module pfh_rr_arb_chk #(
    parameter  int unsigned N      = 4,
    localparam int unsigned IDX_W  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] request,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_index,
    input logic             grant_valid
);

  // Grant one requester whenever any requests
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0));

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  // Grant a steady requester within N - 1 advancing grants to others
  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [WAIT_W-1:0] passed_over;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[i] || grant[i]) begin
        passed_over <= '0;
      end else if (advance && passed_over != WAIT_W'(N)) begin
        passed_over <= passed_over + 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) request[i] |-> 32'(passed_over) < N);
  end

endmodule

bind pfh_rr_arb pfh_rr_arb_chk #(
    .N(N)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
