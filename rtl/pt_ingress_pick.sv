// Oldest-first pick

module pt_ingress_pick #(
  parameter int unsigned N     = 32,
  parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic [    N-1:0] i_bits,
  input  logic [IDX_W-1:0] i_start,
  output logic [IDX_W-1:0] o_index,
  output logic             o_any
);

  logic [    N-1:0] from_start;
  logic [    N-1:0] wrapped;
  logic [IDX_W-1:0] wrapped_index;
  logic             wrapped_any;
  logic [IDX_W-1:0] plain_index;
  logic             plain_any;

  // Keep the entries at or after the start, which are the older ones
  always_comb begin
    for (int unsigned pos = 0; pos < N; pos++) begin
      from_start[pos] = IDX_W'(pos) >= i_start;
    end
  end

  assign wrapped = i_bits & from_start;

  // Search from the start and from the bottom in parallel
  pt_find_first #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_wrapped (
    .i_bits (wrapped),
    .o_index(wrapped_index),
    .o_any  (wrapped_any)
  );

  pt_find_first #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_plain (
    .i_bits (i_bits),
    .o_index(plain_index),
    .o_any  (plain_any)
  );

  assign o_index = wrapped_any ? wrapped_index : plain_index;
  assign o_any   = plain_any;

endmodule
