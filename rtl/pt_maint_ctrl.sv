// Maintenance and CAR controller

/* verilator lint_off UNUSEDSIGNAL */
module pt_maint_ctrl
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,
  input logic [1:0] i_slices_log2,

  // Commands from the register file, and status back to it and to the slices
  input  maint_req_t    i_req,
  output maint_status_t o_status,

  // Set walkers
  output logic      [MAX_SLICES-1:0] o_walk_start,
  output walk_cmd_t                  o_walk_cmd,
  input  logic      [MAX_SLICES-1:0] i_walk_busy,
  input  logic      [MAX_SLICES-1:0] i_walk_done,

  // Writes awaiting their B on the manager port
  input logic [MEM_WR_SLOTS-1:0] i_wr_busy,
  input logic [MEM_WR_SLOTS-1:0] i_wr_free
);
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_status     = '0;
  assign o_walk_start = '0;
  assign o_walk_cmd   = '0;

endmodule
