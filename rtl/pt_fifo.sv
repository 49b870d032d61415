// Flop FIFO

module pt_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 2
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_valid,
  output logic             o_full
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [  PTR_W-1:0]            head_r;
  logic [  PTR_W-1:0]            tail_r;
  logic [COUNT_W-1:0]            count_r;

  // Storage. The free tail entry takes the input in every cycle, so the push strobe, which
  // is decided late, reaches only the pointers.
  always_ff @(posedge i_clk) begin
    if (!o_full) begin
      entry_r[tail_r] <= i_data;
    end
  end

  // Update pointers and count. Pop only selects a precomputed value, to keep it off the adders.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= head_r + 1'b1;
      end
      unique case ({
        i_push, i_pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: ;
      endcase
    end
  end

  assign o_data  = entry_r[head_r];
  assign o_valid = count_r != '0;
  assign o_full  = count_r == COUNT_W'(DEPTH);

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "pt_fifo: DEPTH must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  // Keep a model queue; every pop takes the oldest entry pushed, so an entry leaves after
  // at most DEPTH - 1 pops of older ones
  logic        [WIDTH-1:0] model_q    [$];
  logic        [WIDTH-1:0] model_head;
  int unsigned             model_size;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      if (i_pop && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (i_push) begin
        model_q.push_back(i_data);
      end
    end
  end

  always_comb begin
    model_size = model_q.size();
    model_head = (model_size != 0) ? model_q[0] : '0;
  end

  a_model_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid == (model_size != 0) && o_full == (model_size == DEPTH));

  a_model_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data === model_head);
`endif

endmodule
