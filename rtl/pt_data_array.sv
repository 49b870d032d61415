// Data array

module pt_data_array
  import pt_pkg::*;
(
  input  logic  i_clk,
  input  logic  i_rst_n,

  // One operation a cycle; the pipeline keeps each bank's busy time
  input  logic  i_dop_valid,
  input  dop_t  i_dop,

  // One corrected half a cycle, DATA_RD_LAT and DATA_RD_LAT + 1 cycles after a read
  output logic  o_dres_valid,
  output dres_t o_dres
);

endmodule
