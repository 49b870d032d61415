// Memory port

module pt_mem_port
  import pt_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_mem_ready,

  // Per slice
  input  logic [MAX_SLICES-1:0]               i_rd_valid,
  output logic [MAX_SLICES-1:0]               o_rd_ready,
  input  mem_rd_t [MAX_SLICES-1:0]            i_rd,
  output logic [MAX_SLICES-1:0]               o_fill_valid,
  output mem_fill_t [MAX_SLICES-1:0]          o_fill,
  input  logic [MAX_SLICES-1:0]               i_wb_valid,
  output logic [MAX_SLICES-1:0]               o_wb_ready,
  input  wb_entry_t [MAX_SLICES-1:0]          i_wb,

  // AXI4 manager
  output logic                                o_m_awvalid,
  input  logic                                i_m_awready,
  output logic [M_ID_W-1:0]                   o_m_awid,
  output logic [ADDR_W-1:0]                   o_m_awaddr,
  output logic [AXI_LEN_W-1:0]                o_m_awlen,
  output logic [2:0]                          o_m_awsize,
  output logic [1:0]                          o_m_awburst,
  output logic                                o_m_awuser,
  output logic                                o_m_wvalid,
  input  logic                                i_m_wready,
  output logic [M_DATA_W-1:0]                 o_m_wdata,
  output logic [M_STRB_W-1:0]                 o_m_wstrb,
  output logic                                o_m_wlast,
  input  logic                                i_m_bvalid,
  output logic                                o_m_bready,
  input  logic [M_ID_W-1:0]                   i_m_bid,
  input  logic [1:0]                          i_m_bresp,
  output logic                                o_m_arvalid,
  input  logic                                i_m_arready,
  output logic [M_ID_W-1:0]                   o_m_arid,
  output logic [ADDR_W-1:0]                   o_m_araddr,
  output logic [AXI_LEN_W-1:0]                o_m_arlen,
  output logic [2:0]                          o_m_arsize,
  output logic [1:0]                          o_m_arburst,
  input  logic                                i_m_rvalid,
  output logic                                o_m_rready,
  input  logic [M_ID_W-1:0]                   i_m_rid,
  input  logic [M_DATA_W-1:0]                 i_m_rdata,
  input  logic [1:0]                          i_m_rresp,
  input  logic                                i_m_rlast,

  output logic                                o_bresp_err,
  output logic                                o_idle
);

endmodule
