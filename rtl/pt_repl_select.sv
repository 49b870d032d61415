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
  way_mask_t   [RRPV_LEVELS-1:0] level_match;
  // Value 0 is the top when no higher value is present, so its presence is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [RRPV_LEVELS-1:0] level_present;
  /* verilator lint_on UNUSEDSIGNAL */
  way_t        [RRPV_LEVELS-1:0] level_way;
  rrpv_t                         rrpv_top;
  rrpv_t                         rrpv_age;
  way_t                          rrip_way;
  repl_state_t                   rrip_state;
  way_t                          invalid_way;
  logic                          invalid_any;
  logic        [ PLRU_NODES-1:0] lower_has;
  logic        [ PLRU_NODES-1:0] upper_has;
  logic        [ PLRU_NODES-1:0] plru_bits;
  way_t                          plru_way;

  // Every branch works from the inputs in parallel: a balanced find-first tree for the
  // invalid candidates and one for each value level, so the choice is a few muxes after them

  assign invalid_cand = i_cand & ~i_valid;

  pt_find_first #(
    .N(NUM_WAYS)
  ) u_invalid (
    .i_bits (invalid_cand),
    .o_index(invalid_way),
    .o_any  (invalid_any)
  );

  // Candidates at each value, and the lowest way of each level
  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      rrpv[w] = i_state[RRPV_W*w+:RRPV_W];
      for (int unsigned v = 0; v < RRPV_LEVELS; v++) begin
        level_match[v][w] = i_cand[w] && (rrpv[w] == rrpv_t'(v));
      end
    end
  end

  for (genvar v = 0; v < RRPV_LEVELS; v++) begin : g_level_ff
    pt_find_first #(
      .N(NUM_WAYS)
    ) u_level (
      .i_bits (level_match[v]),
      .o_index(level_way[v]),
      .o_any  (level_present[v])
    );
  end

  // Highest value present, and the victim at it
  always_comb begin
    if (level_present[3]) begin
      rrpv_top = 2'd3;
      rrip_way = level_way[3];
    end else if (level_present[2]) begin
      rrpv_top = 2'd2;
      rrip_way = level_way[2];
    end else if (level_present[1]) begin
      rrpv_top = 2'd1;
      rrip_way = level_way[1];
    end else begin
      rrpv_top = 2'd0;
      rrip_way = level_way[0];
    end
    rrpv_age = RRPV_MAX - rrpv_top;
  end

  // Age every candidate so the victim reaches the top value
  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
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

  // Walk the tree, leaving a half that holds no candidate. Each level's direction is formed
  // for every node of the level at once, and the path only selects among them.
  assign plru_bits = i_state[PLRU_NODES-1:0];

  always_comb begin
    logic [PLRU_NODES-1:0] go_upper;
    for (int unsigned n = 0; n < PLRU_NODES; n++) begin
      go_upper[n] = plru_bits[n] ? upper_has[n] : !lower_has[n];
    end
    plru_way = '0;
    for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
      plru_way[WAY_W-1-level] = go_upper[(1<<level)-1+32'(plru_way>>(WAY_W-level))];
    end
  end

  // Invalid candidates first, then the policy
  always_comb begin
    o_found = |i_cand;
    o_way   = '0;
    o_state = i_state;
    if (invalid_any) begin
      o_way = invalid_way;
    end else if (i_plru) begin
      o_way = plru_way;
    end else begin
      o_way   = rrip_way;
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
