// Credit channel sender

module pt_credit_tx #(
  parameter int unsigned WIDTH   = 8,
  parameter int unsigned CREDITS = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // Unit side: the transfer is taken in the cycle both are high
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,

  // Wire side: drive flops out, credit pin in
  output logic             o_valid,
  output logic [WIDTH-1:0] o_data,
  input  logic             i_credit,

  // Every credit home and nothing on the wire
  output logic o_idle
);

  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);

  logic               valid_r;
  logic [  WIDTH-1:0] data_r;
  logic               credit_r;
  logic [COUNT_W-1:0] count_r;
  logic               send;

  assign o_ready = count_r != '0;
  assign send    = i_valid && o_ready;

  // Capture the returned credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= 1'b0;
    end else begin
      credit_r <= i_credit;
    end
  end

  // Count free receiver entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= COUNT_W'(CREDITS);
    end else begin
      unique case ({
        send, credit_r
      })
        2'b10:   count_r <= count_r - 1'b1;
        2'b01:   count_r <= count_r + 1'b1;
        default: ;
      endcase
    end
  end

  // Drive the wire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      data_r <= i_data;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_idle  = !valid_r && !credit_r && count_r == COUNT_W'(CREDITS);

`ifndef SYNTHESIS
  initial begin
    assert (CREDITS >= 1)
    else $fatal(1, "pt_credit_tx: CREDITS must be at least 1");
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(CREDITS));

  a_no_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r |-> count_r != COUNT_W'(CREDITS));

  a_no_wire_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);
`endif

endmodule
