// Round-robin arbiter proof harness

module rr_arb_check #(
  parameter int unsigned N = 4
) (
  input logic         i_clk,
  input logic         i_rst_n,
  input logic [N-1:0] i_req,
  input logic         i_advance
);

  localparam int unsigned WAIT_W = $clog2(N) + 1;

  logic [N-1:0]             grant;
  logic                     any;
  logic [N-1:0][WAIT_W-1:0] passed_r;
  logic                     started_r = 1'b0;

  pt_rr_arb #(
    .N(N)
  ) u_dut (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_req),
    .i_advance(i_advance),
    .o_grant  (grant),
    .o_any    (any)
  );

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Count the grants that pass over a waiting request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int unsigned r = 0; r < N; r++) begin
        if (!i_req[r] || (grant[r] && i_advance)) begin
          passed_r[r] <= '0;
        end else if (i_advance && any) begin
          passed_r[r] <= passed_r[r] + 1'b1;
        end
      end
    end
  end

  // Grant one requester, and each waiting one within N - 1 grants to others
  a_onehot :
  assert property (@(posedge i_clk) !i_rst_n || (grant & (grant - 1'b1)) == '0);
  a_grant_requested :
  assert property (@(posedge i_clk) !i_rst_n || (grant & ~i_req) == '0);
  a_any_grants :
  assert property (@(posedge i_clk) !i_rst_n || any == (i_req != '0));

  for (genvar r = 0; r < N; r++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge i_clk) !i_rst_n || passed_r[r] < WAIT_W'(N));
  end

endmodule
