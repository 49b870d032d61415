// Decision stage write-data properties

module slice_ctrl_props
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic         i_clk,
  input logic         i_rst_n,
  input logic         i_valid,
  input stage3_t      i_p3,
  input logic         o_state_write,
  input slice_state_t o_state_wdata,
  input logic         o_sct_write,
  input set_t         o_sct_wset,
  input sct_row_t     o_sct_wrow
);

  logic started_r = 1'b0;

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // A pass that writes nothing gives its own view as write data, because the lookup forwards
  // the write data to a younger pass of the same set or row whether it is written or not
  a_state_unwritten :
  assert property (@(posedge i_clk)
      !i_rst_n || !i_valid || o_state_write || o_state_wdata == i_p3.state);
  a_sct_unwritten :
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || o_sct_write || o_sct_wrow == i_p3.sct);
  a_sct_wset :
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || o_sct_wset == i_p3.pass.sct_set);

endmodule

bind pt_slice_ctrl slice_ctrl_props u_props (.*);
