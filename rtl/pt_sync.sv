// Two-flop synchronizer wrapper

module pt_sync #(
  parameter logic RESET_VALUE = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_d,
  output logic o_q
);

  logic meta_r;
  logic sync_r;

  // Sample the asynchronous input twice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_d;
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

`ifndef SYNTHESIS
  // Output follows the first stage one cycle later
  a_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 (sync_r == $past(meta_r)));
`endif

endmodule
