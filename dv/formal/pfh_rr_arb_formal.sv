// Round-robin arbiter proof wrapper

module pfh_rr_arb_formal #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0] request,
    input logic         advance
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;

  pfh_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Grant at most one requester, and one whenever any requests
  a_grant_onehot :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);

  a_grant_requested :
  assert property (@(posedge clk) !rst_n || (grant & ~request) == '0);

  a_grant_valid :
  assert property (@(posedge clk) !rst_n || grant_valid == (request != '0));

  a_grant_index :
  assert property (@(posedge clk) !rst_n || !grant_valid || grant[grant_index]);

  // Count the grants a steady requester loses to others
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] passed_over;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[i] || grant[i]) begin
        passed_over <= '0;
      end else if (advance && passed_over != WAIT_W'(N)) begin
        passed_over <= passed_over + 1'b1;
      end
    end

    // Grant a steady requester within N - 1 advancing grants to others
    a_fair :
    assert property (@(posedge clk) !rst_n || !request[i] || 32'(passed_over) < N);
  end

endmodule
