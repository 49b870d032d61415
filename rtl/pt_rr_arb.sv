// Round-robin arbiter

module pt_rr_arb #(
  parameter int unsigned N     = 4,
  parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [N-1:0] i_req,
  input  logic         i_advance,
  output logic [N-1:0] o_grant,
  output logic         o_any
);

  logic [IDX_W-1:0] last_r;
  logic [    N-1:0] above;
  logic [    N-1:0] masked;
  logic [IDX_W-1:0] masked_index;
  logic             masked_any;
  logic [IDX_W-1:0] plain_index;
  logic             plain_any;
  logic [IDX_W-1:0] grant_index;

  // Mask off the requests at or below the last grant
  always_comb begin
    for (int unsigned pos = 0; pos < N; pos++) begin
      above[pos] = IDX_W'(pos) > last_r;
    end
  end

  assign masked = i_req & above;

  // Search above the last grant and from the bottom in parallel
  pt_find_first #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_masked (
    .i_bits (masked),
    .o_index(masked_index),
    .o_any  (masked_any)
  );

  pt_find_first #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_plain (
    .i_bits (i_req),
    .o_index(plain_index),
    .o_any  (plain_any)
  );

  assign grant_index = masked_any ? masked_index : plain_index;
  assign o_any       = plain_any;
  assign o_grant     = plain_any ? ({{(N - 1) {1'b0}}, 1'b1} << grant_index) : '0;

  // Remember the winner; after reset the search starts at the bottom
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else if (i_advance && o_any) begin
      last_r <= grant_index;
    end
  end

`ifndef SYNTHESIS
  logic [N-1:0] lower;

  assign lower = (o_grant - 1'b1) & i_req;

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_any_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any == (o_grant != '0));
  a_grant_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_any |-> (masked_any ? ((lower & above) == '0 && above[grant_index]) : (lower == '0)));

  // Count the grants that pass over each waiting request; a request is granted within
  // N - 1 grants to others
  logic [N-1:0][IDX_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int unsigned r = 0; r < N; r++) begin
        if (!i_req[r] || (o_grant[r] && i_advance)) begin
          passed_r[r] <= '0;
        end else if (i_advance && o_any) begin
          passed_r[r] <= passed_r[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < N; r++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[r] < (IDX_W + 1)'(N));
  end
`endif

endmodule
