// Write-back buffer

module pt_wbb
  import pt_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // Lines from the slice
  input  logic                      i_push_valid,
  output logic                      o_push_ready,
  input  wb_entry_t                 i_push,
  output logic [WBB_W:0]            o_free_count,

  // Entries not yet handed to the memory port
  output logic [NUM_WBB-1:0]        o_cam_valid,
  output line_addr_t [NUM_WBB-1:0]  o_cam_addr,

  // Oldest entry to the memory port
  output logic                      o_mem_valid,
  input  logic                      i_mem_ready,
  output wb_entry_t                 o_mem,

  output logic                      o_idle
);

endmodule
