// Set walker

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module pt_set_walker
  import pt_pkg::*;
#(
  parameter int unsigned SLICE_ID = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,

  // Command from the controller
  input  logic      i_start,
  input  walk_cmd_t i_cmd,
  output logic      o_busy,
  output logic      o_done,

  // Operations into the slice pipeline and their outcomes
  output logic      o_wop_valid,
  input  logic      i_wop_ready,
  output walk_op_t  o_wop,
  input  logic      i_wres_valid,
  input  walk_res_t i_wres,

  // Ways the walker holds, and the lines it is removing
  output logic       [WALK_HOLDS-1:0] o_hold_valid,
  output set_t       [WALK_HOLDS-1:0] o_hold_set,
  output way_t       [WALK_HOLDS-1:0] o_hold_way,
  output logic       [WALK_HOLDS-1:0] o_hold_addr_valid,
  output line_addr_t [WALK_HOLDS-1:0] o_hold_addr,

  // Drain tracking in the slice
  input logic [NUM_MSHR-1:0] i_mshr_busy,
  input logic [NUM_MSHR-1:0] i_mshr_free,
  input logic                i_retq_empty,
  input logic [   WBB_W:0]   i_wbb_count,
  input logic                i_wbb_pop
);
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_busy            = 1'b0;
  assign o_done            = 1'b0;
  assign o_wop_valid       = 1'b0;
  assign o_wop             = '0;
  assign o_hold_valid      = '0;
  assign o_hold_set        = '0;
  assign o_hold_way        = '0;
  assign o_hold_addr_valid = '0;
  assign o_hold_addr       = '0;

endmodule
