// Credit channel receiver

module pt_credit_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // Wire side: the sender's drive flops in, a credit flop out
  input  logic             i_valid,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_credit,

  // Unit side
  output logic             o_valid,
  output logic [WIDTH-1:0] o_data,
  input  logic             i_pop,

  output logic o_empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [  PTR_W-1:0]            head_r;
  logic [  PTR_W-1:0]            tail_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          credit_r;

  // Storage: the wire is written straight into the tail entry. Entries are picked by compare,
  // not by index, because a depth that is not a power of two leaves pointer values unused.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (i_valid && tail_r == PTR_W'(k)) begin
        entry_r[k] <= i_data;
      end
    end
  end

  always_comb begin
    o_data = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (head_r == PTR_W'(k)) begin
        o_data = entry_r[k];
      end
    end
  end

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_valid) begin
        tail_r <= (tail_r == PTR_W'(DEPTH - 1)) ? '0 : tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= (head_r == PTR_W'(DEPTH - 1)) ? '0 : head_r + 1'b1;
      end
      unique case ({
        i_valid, i_pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: ;
      endcase
    end
  end

  // Return a credit for every entry taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= 1'b0;
    end else begin
      credit_r <= i_pop;
    end
  end

  assign o_valid  = count_r != '0;
  assign o_credit = credit_r;
  assign o_empty  = count_r == '0 && !credit_r;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "pt_credit_fifo: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_r != COUNT_W'(DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_no_credit_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_credit);
`endif

endmodule
