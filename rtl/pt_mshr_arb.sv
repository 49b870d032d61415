// Round-robin arbiter

module pt_mshr_arb #(
  parameter int unsigned N = 32
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [N-1:0] i_req,
  input  logic         i_taken,
  output logic [N-1:0] o_grant,
  output logic         o_any
);

  localparam int unsigned LEVELS = $clog2(N);

  logic [N-1:0] above_r;
  logic [N-1:0] masked;
  logic [N-1:0] masked_onehot;
  logic         masked_any;
  logic [N-1:0] plain_onehot;
  logic         plain_any;
  logic [N-1:0] spread        [LEVELS+1];
  logic [N-1:0] next_above;

  assign masked = i_req & above_r;

  // Search above the last grant and from the bottom in parallel
  pt_mshr_find_first #(
    .N(N)
  ) u_masked (
    .i_bits  (masked),
    .o_onehot(masked_onehot),
    .o_any   (masked_any)
  );

  pt_mshr_find_first #(
    .N(N)
  ) u_plain (
    .i_bits  (i_req),
    .o_onehot(plain_onehot),
    .o_any   (plain_any)
  );

  assign o_grant   = masked_any ? masked_onehot : plain_onehot;
  assign o_any     = plain_any;

  // Mark every position above the grant, in log2(N) levels
  assign spread[0] = o_grant;
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    assign spread[level+1] = spread[level] | (spread[level] << (1 << level));
  end

  assign next_above = spread[LEVELS] << 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else if (i_taken && o_any) begin
      above_r <= next_above;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_any_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any == (o_grant != '0));
`endif

endmodule
