// Lowest set bit finder

module pt_mshr_find_first #(
  parameter int unsigned N     = 32,
  parameter int unsigned IDX_W = $clog2(N)
) (
  input  logic [    N-1:0] i_bits,
  output logic [IDX_W-1:0] o_index,
  output logic             o_any
);

  localparam int unsigned LEVELS = $clog2(N);

  logic [N-1:0]            node_any;
  logic [N-1:0][IDX_W-1:0] node_index;

  // Pair the nodes of each level in a balanced tree, lower half first. Each level reads a
  // node pair before it is overwritten, so the nodes are updated in place.
  always_comb begin
    node_any   = i_bits;
    node_index = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned pair = 0; pair < (N >> (level + 1)); pair++) begin
        node_index[pair] = node_any[2*pair] ? node_index[2*pair] :
            (node_index[2*pair+1] | (IDX_W'(1) << level));
        node_any[pair] = node_any[2*pair] | node_any[2*pair+1];
      end
    end
  end

  assign o_index = node_index[0];
  assign o_any   = node_any[0];

`ifndef SYNTHESIS
  initial begin
    assert (N >= 2 && (N & (N - 1)) == 0 && IDX_W == LEVELS)
    else $fatal(1, "pt_mshr_find_first: N must be a power of two");
  end
`endif

endmodule
