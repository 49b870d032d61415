// Lowest set bit finder

module pt_find_first #(
  parameter int unsigned N     = 32,
  parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic [    N-1:0] i_bits,
  output logic [IDX_W-1:0] o_index,
  output logic             o_any
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned PADDED = 1 << LEVELS;

  logic [PADDED-1:0]            node_any;
  logic [PADDED-1:0][IDX_W-1:0] node_index;

  // Pair the nodes of each level in a balanced tree, lower half first. Each level reads a
  // node pair before it is overwritten, so the nodes are updated in place.
  always_comb begin
    node_any        = '0;
    node_any[N-1:0] = i_bits;
    node_index = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned pair = 0; pair < (PADDED >> (level + 1)); pair++) begin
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
    assert (IDX_W >= LEVELS)
    else $fatal(1, "pt_find_first: IDX_W too narrow");
  end
`endif

endmodule
