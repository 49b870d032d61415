// Register file

module pt_regs
  import pt_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // APB4
  input  logic                     i_psel,
  input  logic                     i_penable,
  input  logic                     i_pwrite,
  input  logic [APB_ADDR_W-1:0]    i_paddr,
  input  logic [APB_DATA_W-1:0]    i_pwdata,
  input  logic [APB_DATA_W/8-1:0]  i_pstrb,
  input  logic [2:0]               i_pprot,
  output logic                     o_pready,
  output logic [APB_DATA_W-1:0]    o_prdata,
  output logic                     o_pslverr,

  // Configuration and status
  output cfg_t                     o_cfg,
  input  logic                     i_init_done,
  input  logic                     i_mem_ready,
  input  logic                     i_idle,
  input  logic                     i_empty,
  input  logic                     i_mem_err,

  output logic                     o_irq_err,
  output logic                     o_irq_maint
);

endmodule
