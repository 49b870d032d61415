// Two-entry skid buffer

module pt_ingress_skid #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             push;
  logic             out_free;

  assign o_ready  = !skid_valid_r;
  assign push     = i_valid && !skid_valid_r;
  assign out_free = !out_valid_r || i_ready;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r  <= skid_valid_r || push;
      skid_valid_r <= 1'b0;
    end else if (push) begin
      skid_valid_r <= 1'b1;
    end
  end

  // Data
  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (push && !out_free) begin
      skid_data_r <= i_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_skid_only_when_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);
`endif

endmodule
