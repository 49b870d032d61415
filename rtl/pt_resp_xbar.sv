// Response crossbar

module pt_resp_xbar
  import pt_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  input  logic [MAX_SLICES-1:0]            i_rd_valid,
  output logic [MAX_SLICES-1:0]            o_rd_ready,
  input  rd_resp_t [MAX_SLICES-1:0]        i_rd,
  input  logic [MAX_SLICES-1:0]            i_wack_valid,
  output logic [MAX_SLICES-1:0]            o_wack_ready,
  input  wr_ack_t [MAX_SLICES-1:0]         i_wack,

  output logic [NUM_PORTS-1:0]             o_rd_valid,
  output rd_resp_t [NUM_PORTS-1:0]         o_rd,
  output logic [NUM_PORTS-1:0]             o_wack_valid,
  output wr_ack_t [NUM_PORTS-1:0]          o_wack
);

endmodule
