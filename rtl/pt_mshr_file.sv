// MSHR file

module pt_mshr_file
  import pt_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  // Entry view for the hazard CAM and merge decisions, all registered
  output logic [NUM_MSHR-1:0]               o_valid,
  output line_addr_t [NUM_MSHR-1:0]         o_addr,
  output logic [NUM_MSHR-1:0]               o_rd_mergeable,
  output logic [NUM_MSHR-1:0]               o_wr_mergeable,
  output logic                              o_alloc_ready,
  output mshr_idx_t                         o_alloc_idx,

  // Ways held by selected victims until their install pass ends
  output logic [NUM_MSHR-1:0]               o_resv_valid,
  output set_t [NUM_MSHR-1:0]               o_resv_set,
  output way_t [NUM_MSHR-1:0]               o_resv_way,
  output logic [NUM_MSHR-1:0]               o_victim_valid,
  output line_addr_t [NUM_MSHR-1:0]         o_victim_addr,

  // Commands from P3
  input  logic                              i_cmd_valid,
  input  mshr_cmd_t                         i_cmd,

  // Passes for the pipeline and their outcomes
  output logic                              o_mop_valid,
  input  logic                              i_mop_ready,
  output mop_t                              o_mop,
  input  logic                              i_mres_valid,
  input  mres_t                             i_mres,

  // Memory reads and fills
  output logic                              o_mrd_valid,
  input  logic                              i_mrd_ready,
  output mem_rd_t                           o_mrd,
  input  logic                              i_fill_valid,
  input  mem_fill_t                         i_fill,

  // Read data for targets
  output logic                              o_ret_valid,
  input  logic                              i_ret_ready,
  output rd_resp_t                          o_ret,

  // Lines for the write-back buffer
  output logic                              o_wb_valid,
  input  logic                              i_wb_ready,
  output wb_entry_t                         o_wb,

  output logic                              o_idle
);

endmodule
