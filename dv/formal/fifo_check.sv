// Flop FIFO proof harness

module fifo_check #(
  parameter int unsigned WIDTH = 2,
  parameter int unsigned DEPTH = 4
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_push,
  input logic [WIDTH-1:0] i_data,
  input logic             i_pop,
  input logic             i_pick
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] data;
  logic               valid;
  logic               full;
  logic [COUNT_W-1:0] held_r;
  logic               track_r;
  logic [  WIDTH-1:0] track_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [COUNT_W-1:0] waited_r;
  logic               take;
  logic               started_r = 1'b0;

  pt_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_data (i_data),
    .i_pop  (i_pop),
    .o_data (data),
    .o_valid(valid),
    .o_full (full)
  );

  // Start in reset; push only with room and pop only when valid
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_push || !full);
      assume (!i_pop || valid);
    end
  end

  // Count the entries held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Follow one pushed entry, chosen freely, to its pop. It has the entries held before it
  // ahead, and counts the cycles in which the consumer pops or nothing is held.
  assign take = i_push && i_pick && !track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r  <= 1'b0;
      ahead_r  <= '0;
      waited_r <= '0;
    end else if (take) begin
      track_r      <= 1'b1;
      track_data_r <= i_data;
      ahead_r      <= held_r - COUNT_W'(i_pop);
      waited_r     <= '0;
    end else if (track_r && i_pop) begin
      track_r  <= ahead_r != '0;
      ahead_r  <= ahead_r - 1'b1;
      waited_r <= waited_r + 1'b1;
    end
  end

  // Flags follow the count, the chosen entry stays in until its turn, leaves with its own
  // data, and leaves after at most DEPTH - 1 pops of older entries
  a_valid :
  assert property (@(posedge i_clk) !i_rst_n || valid == (held_r != '0));
  a_full :
  assert property (@(posedge i_clk) !i_rst_n || full == (held_r == COUNT_W'(DEPTH)));
  a_held :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || ahead_r < held_r);
  a_order :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || ahead_r != '0 || data == track_data_r);
  a_wait_bound :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || waited_r + ahead_r < COUNT_W'(DEPTH));

endmodule
