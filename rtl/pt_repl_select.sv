// Victim selection

module pt_repl_select
  import pt_pkg::*;
(
  input  logic        i_plru,
  input  way_mask_t   i_valid,
  input  way_mask_t   i_cand,
  input  repl_state_t i_state,
  output logic        o_found,
  output way_t        o_way,
  output repl_state_t o_state
);

  localparam int unsigned RRPV_W = 2;
  localparam int unsigned RRPV_LEVELS = 4;
  localparam logic [RRPV_W-1:0] RRPV_MAX = 2'd3;
  localparam int unsigned PLRU_LEVELS = WAY_W;
  localparam int unsigned PLRU_NODES = NUM_WAYS - 1;

  typedef logic [RRPV_W-1:0] rrpv_t;

  way_mask_t                     invalid_cand;
  rrpv_t       [   NUM_WAYS-1:0] rrpv;
  logic        [RRPV_LEVELS-1:0] level_present;
  rrpv_t                         rrpv_top;
  rrpv_t                         rrpv_age;
  way_mask_t                     rrip_match;
  repl_state_t                   rrip_state;
  logic        [ PLRU_NODES-1:0] lower_has;
  logic        [ PLRU_NODES-1:0] upper_has;
  logic        [ PLRU_NODES-1:0] plru_bits;
  way_t                          plru_way;

  // Lowest set way of a mask
  function automatic way_t lowest_way(input way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) way = way_t'(w);
    end
    return way;
  endfunction

  assign invalid_cand = i_cand & ~i_valid;

  // Find the highest value among the candidates
  always_comb begin
    level_present = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      rrpv[w] = i_state[RRPV_W*w+:RRPV_W];
      if (i_cand[w]) level_present[rrpv[w]] = 1'b1;
    end
    rrpv_top = '0;
    for (int unsigned v = 1; v < RRPV_LEVELS; v++) begin
      if (level_present[v]) rrpv_top = rrpv_t'(v);
    end
    rrpv_age = RRPV_MAX - rrpv_top;
  end

  // Age every candidate so the victim reaches the top value
  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      rrip_match[w]                = i_cand[w] && (rrpv[w] == rrpv_top);
      rrip_state[RRPV_W*w+:RRPV_W] = i_cand[w] ? rrpv[w] + rrpv_age : rrpv[w];
    end
  end

  // Mark which halves below each tree node hold a candidate
  for (genvar level = 0; level < PLRU_LEVELS; level++) begin : g_level
    localparam int unsigned HALF_WAYS = NUM_WAYS >> (level + 1);
    for (genvar prefix = 0; prefix < (1 << level); prefix++) begin : g_node
      assign lower_has[(1<<level)-1+prefix] = |i_cand[(2*prefix)*HALF_WAYS+:HALF_WAYS];
      assign upper_has[(1<<level)-1+prefix] = |i_cand[(2*prefix+1)*HALF_WAYS+:HALF_WAYS];
    end
  end

  // Walk the tree, leaving a half that holds no candidate
  assign plru_bits = i_state[PLRU_NODES-1:0];

  always_comb begin
    way_t node;
    plru_way = '0;
    for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
      node     = way_t'((1 << level) - 1) + plru_way;
      plru_way = {plru_way[WAY_W-2:0], plru_bits[node] ? upper_has[node] : !lower_has[node]};
    end
  end

  // Invalid candidates first, then the policy
  always_comb begin
    o_found = |i_cand;
    o_way   = '0;
    o_state = i_state;
    if (|invalid_cand) begin
      o_way = lowest_way(invalid_cand);
    end else if (i_plru) begin
      o_way = plru_way;
    end else begin
      o_way   = lowest_way(rrip_match);
      o_state = rrip_state;
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    // Victim is a candidate, and an invalid one when there is one
    if (o_found && !$isunknown({i_plru, i_valid, i_cand, i_state})) begin
      assert final (i_cand[o_way]);
      assert final (!(|invalid_cand) || !i_valid[o_way]);
    end
    // Aging leaves the victim at the top value
    if (o_found && !(|invalid_cand) && !i_plru && !$isunknown({i_cand, i_state})) begin
      assert final (o_state[RRPV_W*o_way+:RRPV_W] == RRPV_MAX);
    end
  end
`endif

endmodule
