// Request crossbar

module pt_req_xbar
  import pt_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  input  logic [NUM_PORTS-1:0]             i_valid,
  output logic [NUM_PORTS-1:0]             o_ready,
  input  line_req_t [NUM_PORTS-1:0]        i_req,
  input  slice_t [NUM_PORTS-1:0]           i_slice,

  output logic [MAX_SLICES-1:0]            o_valid,
  input  logic [MAX_SLICES-1:0]            i_ready,
  output line_req_t [MAX_SLICES-1:0]       o_req
);

endmodule
