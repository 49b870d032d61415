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

endmodule
