// Retention decision

/* verilator lint_off UNUSEDSIGNAL */
module pt_sc_decide
  import pt_pkg::*;
(
  input logic                        i_enable,
  input logic      [            2:0] i_limit,
  input set_t                        i_src_set,
  input pressure_t                   i_src_p,
  input logic                        i_victim_valid,
  input logic                        i_victim_retained,
  input sct_row_t                    i_row,
  input pressure_t [      SCT_K-1:0] i_dest_p,
  input sc_sweep_t                   i_sweep,
  input logic                        i_sweep_valid,
  input pressure_t [      SCT_K-1:0] i_low_p,
  input logic                        i_retq_room,
  output sc_decision_t               o_decision
);
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_decision = '0;

endmodule
