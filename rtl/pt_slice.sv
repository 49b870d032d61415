// Cache slice

module pt_slice
  import pt_pkg::*;
#(
  parameter int unsigned SLICE_ID = 0
) (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  cfg_t       i_cfg,
  input  logic       i_mem_ready,

  // Line requests from the request crossbar
  input  logic       i_req_valid,
  output logic       o_req_ready,
  input  line_req_t  i_req,

  // Read data and write commits to the response crossbar
  output logic       o_rd_valid,
  input  logic       i_rd_ready,
  output rd_resp_t   o_rd,
  output logic       o_wack_valid,
  input  logic       i_wack_ready,
  output wr_ack_t    o_wack,

  // Memory reads and fills
  output logic       o_mrd_valid,
  input  logic       i_mrd_ready,
  output mem_rd_t    o_mrd,
  input  logic       i_fill_valid,
  input  mem_fill_t  i_fill,

  // Write-backs from the write-back buffer
  output logic       o_wb_valid,
  input  logic       i_wb_ready,
  output wb_entry_t  o_wb,

  // Status
  output logic       o_init_done,
  output logic       o_idle,
  output logic       o_empty
);

endmodule
