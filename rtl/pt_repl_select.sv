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

endmodule
