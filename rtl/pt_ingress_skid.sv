// Two-entry output buffer with a bypass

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
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             push;

  // Take a new entry while the second entry is free. The taker never waits for the consumer.
  assign o_ready = !skid_valid_r;
  assign push    = i_valid && !skid_valid_r;

  // Offer the held entry first, else the one arriving now, which passes straight through when
  // the consumer takes it at once
  assign o_valid = out_valid_r || i_valid;
  assign o_data  = out_valid_r ? out_data_r : i_data;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (!out_valid_r) begin
      out_valid_r <= push && !i_ready;
    end else if (i_ready) begin
      out_valid_r  <= skid_valid_r || push;
      skid_valid_r <= 1'b0;
    end else if (push) begin
      skid_valid_r <= 1'b1;
    end
  end

  // Data. An empty buffer loads the arriving entry in every cycle, so the late take selects
  // only between ready values.
  always_ff @(posedge i_clk) begin
    if (!out_valid_r) begin
      out_data_r <= i_data;
    end else if (i_ready) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (push && out_valid_r && !i_ready) begin
      skid_data_r <= i_data;
    end
  end

  assign o_empty = !out_valid_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_skid_only_when_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  // The held entry always goes before the arriving one
  a_held_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> o_data == out_data_r);
`endif

endmodule
