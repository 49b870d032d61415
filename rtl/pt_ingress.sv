// Ingress port

module pt_ingress
  import pt_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  cfg_t                         i_cfg,
  input  logic                         i_mem_ready,
  input  logic                         i_accept_en,

  // AXI4 subordinate
  input  logic                         i_awvalid,
  output logic                         o_awready,
  input  logic [S_ID_W-1:0]            i_awid,
  input  logic [ADDR_W-1:0]            i_awaddr,
  input  logic [AXI_LEN_W-1:0]         i_awlen,
  input  logic [2:0]                   i_awsize,
  input  logic [1:0]                   i_awburst,
  input  logic [S_AWUSER_W-1:0]        i_awuser,
  input  logic                         i_wvalid,
  output logic                         o_wready,
  input  logic [S_DATA_W-1:0]          i_wdata,
  input  logic [S_STRB_W-1:0]          i_wstrb,
  input  logic                         i_wlast,
  output logic                         o_bvalid,
  input  logic                         i_bready,
  output logic [S_ID_W-1:0]            o_bid,
  output logic [1:0]                   o_bresp,
  input  logic                         i_arvalid,
  output logic                         o_arready,
  input  logic [S_ID_W-1:0]            i_arid,
  input  logic [ADDR_W-1:0]            i_araddr,
  input  logic [AXI_LEN_W-1:0]         i_arlen,
  input  logic [2:0]                   i_arsize,
  input  logic [1:0]                   i_arburst,
  input  logic [S_ARUSER_W-1:0]        i_aruser,
  output logic                         o_rvalid,
  input  logic                         i_rready,
  output logic [S_ID_W-1:0]            o_rid,
  output logic [S_DATA_W-1:0]          o_rdata,
  output logic [1:0]                   o_rresp,
  output logic                         o_rlast,

  // Line requests to the request crossbar
  output logic                         o_req_valid,
  input  logic                         i_req_ready,
  output line_req_t                    o_req,
  output slice_t                       o_req_slice,

  // Responses from the response crossbar, never back-pressured
  input  logic                         i_rd_valid,
  input  rd_resp_t                     i_rd,
  input  logic                         i_wack_valid,
  input  wr_ack_t                      i_wack,

  output logic                         o_idle
);

endmodule
