// Retention queue

/* verilator lint_off UNUSEDSIGNAL */
module pt_retq
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Victims to retain, from P3 of a select pass, and their data from the data array
  input  logic              i_push_valid,
  input  retq_push_t        i_push,
  output logic              o_room,
  output logic [RETQ_W-1:0] o_push_idx,
  input  logic              i_data_valid,
  input  dres_t             i_data,

  // Lines and ways held for the hazard CAM and victim selection
  output logic       [RETQ_DEPTH-1:0] o_cam_valid,
  output line_addr_t [RETQ_DEPTH-1:0] o_cam_addr,
  output logic       [RETQ_DEPTH-1:0] o_resv_valid,
  output set_t       [RETQ_DEPTH-1:0] o_resv_set,
  output way_t       [RETQ_DEPTH-1:0] o_resv_way,
  output logic       [RETQ_DEPTH-1:0] o_victim_valid,
  output line_addr_t [RETQ_DEPTH-1:0] o_victim_addr,

  // Select and install passes on the destination set, and their outcomes
  output logic       o_pass_valid,
  input  logic       i_pass_ready,
  output retq_pass_t o_pass,
  input  logic       i_res_valid,
  input  mres_t      i_res,

  // Lines that could not be retained, for the write-back buffer
  output logic      o_wb_valid,
  input  logic      i_wb_ready,
  output wb_entry_t o_wb,

  output logic o_empty
);
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_room         = 1'b0;
  assign o_push_idx     = '0;
  assign o_cam_valid    = '0;
  assign o_cam_addr     = '0;
  assign o_resv_valid   = '0;
  assign o_resv_set     = '0;
  assign o_resv_way     = '0;
  assign o_victim_valid = '0;
  assign o_victim_addr  = '0;
  assign o_pass_valid   = 1'b0;
  assign o_pass         = '0;
  assign o_wb_valid     = 1'b0;
  assign o_wb           = '0;
  assign o_empty        = 1'b1;

endmodule
