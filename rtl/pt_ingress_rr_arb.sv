// Round-robin arbiter

module pt_ingress_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [N-1:0] i_req,
  input  logic         i_advance,
  output logic [N-1:0] o_grant
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [IDX_W-1:0] last_r;
  logic [IDX_W-1:0] first_idx;
  logic [IDX_W-1:0] after_idx;
  logic             after_found;
  logic [IDX_W-1:0] grant_idx;

  // Find the first requester after the last grant, else the first overall
  always_comb begin
    first_idx   = '0;
    after_idx   = '0;
    after_found = 1'b0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_req[i]) begin
        first_idx = IDX_W'(i);
        if (IDX_W'(i) > last_r) begin
          after_idx   = IDX_W'(i);
          after_found = 1'b1;
        end
      end
    end
    grant_idx = after_found ? after_idx : first_idx;
  end

  always_comb begin
    o_grant = '0;
    if (i_req != '0) begin
      o_grant[grant_idx] = 1'b1;
    end
  end

  // Remember the winner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else if (i_advance && i_req != '0) begin
      last_r <= grant_idx;
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
