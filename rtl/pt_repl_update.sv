// Replacement state update

module pt_repl_update
  import pt_pkg::*;
(
  input  logic        i_plru,
  input  logic        i_hit,
  input  way_t        i_way,
  input  repl_state_t i_state,
  output repl_state_t o_state
);

  localparam int unsigned RRPV_W = 2;
  localparam int unsigned PLRU_LEVELS = WAY_W;
  localparam int unsigned PLRU_NODES = NUM_WAYS - 1;
  localparam logic [RRPV_W-1:0] RRPV_HIT = 2'd0;
  localparam logic [RRPV_W-1:0] RRPV_INSERT = 2'd2;

  always_comb begin
    o_state = i_state;
    if (i_plru) begin
      // Point every node on the path away from the way
      for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
        o_state[(1<<level)-1+(32'(i_way)>>(PLRU_LEVELS-level))] = !i_way[PLRU_LEVELS-1-level];
      end
    end else begin
      // Set the way's re-reference value
      o_state[RRPV_W*i_way+:RRPV_W] = i_hit ? RRPV_HIT : RRPV_INSERT;
    end
  end

`ifndef SYNTHESIS
  // Only the tree bits or the way's own value change
  always_comb begin
    if (!$isunknown({i_plru, i_way, i_state})) begin
      if (i_plru) begin
        assert final (o_state[REPL_W-1:PLRU_NODES] == i_state[REPL_W-1:PLRU_NODES]);
      end else begin
        assert final (((o_state ^ i_state) & ~(REPL_W'(2'b11) << (RRPV_W * i_way))) == '0);
      end
    end
  end
`endif

endmodule
