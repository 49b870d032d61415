// Reset register stage

module pt_rst_stage (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n
);

  // Register the reset; the stage has no reset of its own, it follows its input
  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign o_rst_n = rst_n_r;

endmodule
