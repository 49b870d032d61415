// Lowest set bit finder

module pt_mshr_find_first #(
  parameter int unsigned N = 32
) (
  input  logic [N-1:0] i_bits,
  output logic [N-1:0] o_onehot,
  output logic         o_any
);

  localparam int unsigned LEVELS = $clog2(N);

  logic [N-1:0] prefix[LEVELS+1];

  // OR every lower bit in log2(N) levels
  assign prefix[0] = i_bits;
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    assign prefix[level+1] = prefix[level] | (prefix[level] << (1 << level));
  end

  assign o_onehot = i_bits & ~(prefix[LEVELS] << 1);
  assign o_any    = prefix[LEVELS][N-1];

endmodule
