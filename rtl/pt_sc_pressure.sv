// Set pressure counters and sweep

/* verilator lint_off UNUSEDSIGNAL */
module pt_sc_pressure
  import pt_pkg::*;
#(
  parameter int unsigned NUM_RD = 1 + SCT_K
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [ALPHA_W-1:0]   i_alpha,

  // One saturating update a cycle, from P3
  input logic i_upd_valid,
  input set_t i_upd_set,
  input logic i_upd_up,

  // Combinational reads of the counters
  input  set_t      [NUM_RD-1:0] i_rd_set,
  output pressure_t [NUM_RD-1:0] o_rd_p,

  // Results of the last completed sweep, and the current pressure of its lowest sets
  output sc_sweep_t                o_sweep,
  output logic                     o_sweep_valid,
  output pressure_t [SCT_K-1:0]    o_low_p
);
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_rd_p        = '0;
  assign o_sweep       = '0;
  assign o_sweep_valid = 1'b0;
  assign o_low_p       = '0;

endmodule
