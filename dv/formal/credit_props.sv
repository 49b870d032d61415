// Credit channel properties for simulation

module credit_props #(
  parameter  int unsigned WIDTH          = 8,
  parameter  int unsigned CREDITS        = 4,
  parameter  int unsigned FORWARD_STAGES = 0,
  parameter  int unsigned RETURN_STAGES  = 0,
  localparam int unsigned COUNT_W        = $clog2(CREDITS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Sender: its count, a transfer loaded into the drive flop, a credit counted
  input logic [COUNT_W-1:0] i_tx_count,
  input logic               i_tx_send,
  input logic [  WIDTH-1:0] i_tx_data,
  input logic               i_tx_counted,
  input logic               i_tx_idle,

  // Receiver: its count, a transfer at its pin, the head and its pop
  input logic [COUNT_W-1:0] i_rx_count,
  input logic               i_rx_arrive,
  input logic               i_rx_valid,
  input logic [  WIDTH-1:0] i_rx_data,
  input logic               i_rx_pop,
  input logic               i_rx_empty
);

  localparam int unsigned SUM_W = 16;

  // Cycles from a send to the receiver's pin, and from a pop to the sender's count
  localparam int unsigned FORWARD_LATENCY = FORWARD_STAGES + 1;
  localparam int unsigned RETURN_LATENCY = RETURN_STAGES + 2;

  logic [          SUM_W-1:0] on_wire_r;
  logic [          SUM_W-1:0] entries_r;
  logic [          SUM_W-1:0] returning_r;
  logic [          WIDTH-1:0] sent_q      [$];
  logic                       quiet;

  logic [FORWARD_LATENCY-1:0] sent_r;
  logic [ RETURN_LATENCY-1:0] popped_r;

  // Count transfers sent and not yet at the receiver, its entries (capture flop and storage),
  // and credits popped and not yet counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_wire_r   <= '0;
      entries_r   <= '0;
      returning_r <= '0;
    end else begin
      on_wire_r   <= on_wire_r + SUM_W'(i_tx_send) - SUM_W'(i_rx_arrive);
      entries_r   <= entries_r + SUM_W'(i_rx_arrive) - SUM_W'(i_rx_pop);
      returning_r <= returning_r + SUM_W'(i_rx_pop) - SUM_W'(i_tx_counted);
    end
  end

  // Delay each send and each pop by the wire's latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r   <= '0;
      popped_r <= '0;
    end else begin
      sent_r   <= FORWARD_LATENCY'({sent_r, i_tx_send});
      popped_r <= RETURN_LATENCY'({popped_r, i_rx_pop});
    end
  end

  // Keep the data of the transfers in the channel in send order
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_q.delete();
    end else begin
      if (i_rx_pop && sent_q.size() != 0) begin
        void'(sent_q.pop_front());
      end
      if (i_tx_send) begin
        sent_q.push_back(i_tx_data);
      end
    end
  end

  assign quiet = on_wire_r == '0 && entries_r == '0 && returning_r == '0;

  // No transfer reaches a full receiver, and the receiver's count is its entries
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_arrive |-> entries_r < SUM_W'(CREDITS));
  a_receiver_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SUM_W'(i_rx_count) == entries_r);
  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid == (entries_r != '0));

  // A transfer and a credit each cross their wire in a fixed time
  a_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_arrive == sent_r[FORWARD_LATENCY-1]);
  a_credit_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_counted == popped_r[RETURN_LATENCY-1]);

  // Every credit is in exactly one place
  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SUM_W'(i_tx_count) + on_wire_r + SUM_W'(i_rx_count) + returning_r == SUM_W'(CREDITS));

  // A quiet channel has every credit home, and the idle flags say so
  a_quiet_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet |-> SUM_W'(i_tx_count) == SUM_W'(CREDITS));
  a_idle_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      on_wire_r == '0 && returning_r == '0 |-> quiet == (i_tx_idle && i_rx_empty));

  // Data leave in send order
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_valid |-> sent_q.size() != 0 && i_rx_data == sent_q[0]);

endmodule
