// Credit channel proof harness

module credit_check #(
  parameter int unsigned WIDTH          = 2,
  parameter int unsigned CREDITS        = 3,
  parameter int unsigned FORWARD_STAGES = 0,
  parameter int unsigned RETURN_STAGES  = 0
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_offer,
  input logic [WIDTH-1:0] i_data,
  input logic             i_pop,
  input logic             i_pick
);

  localparam int unsigned SUM_W = 8;

  // Cycles from a send to the receiver's write, and from a pop to the sender's count
  localparam int unsigned FORWARD_LATENCY = FORWARD_STAGES + 1;
  localparam int unsigned RETURN_LATENCY = RETURN_STAGES + 2;

  logic                       ready;
  logic                       send;
  logic                       tx_valid;
  logic [          WIDTH-1:0] tx_data;
  logic                       tx_credit;
  logic                       tx_idle;
  logic                       rx_valid;
  logic [          WIDTH-1:0] rx_data;
  logic                       rx_credit;
  logic                       head_valid;
  logic [          WIDTH-1:0] head_data;
  logic                       rx_empty;
  logic [          SUM_W-1:0] forward_held;
  logic [          SUM_W-1:0] return_held;
  logic [          SUM_W-1:0] on_wire;
  logic [          SUM_W-1:0] returning;
  logic [          SUM_W-1:0] held_r;
  logic                       quiet;
  logic                       track_r;
  logic [          WIDTH-1:0] track_data_r;
  logic [          SUM_W-1:0] ahead_r;
  logic                       take;
  logic                       deep_r;

  logic [FORWARD_LATENCY-1:0] sent_r;
  logic [ RETURN_LATENCY-1:0] popped_r;
  logic                       spent_r;
  logic                       started_r = 1'b0;

  pt_credit_tx #(
    .WIDTH  (WIDTH),
    .CREDITS(CREDITS)
  ) u_tx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_offer),
    .o_ready (ready),
    .i_data  (i_data),
    .o_valid (tx_valid),
    .o_data  (tx_data),
    .i_credit(tx_credit),
    .o_idle  (tx_idle)
  );

  pt_credit_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(CREDITS)
  ) u_rx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (rx_valid),
    .i_data  (rx_data),
    .o_credit(rx_credit),
    .o_valid (head_valid),
    .o_data  (head_data),
    .i_pop   (i_pop),
    .o_empty (rx_empty)
  );

  assign send = i_offer && ready;

  // Start in reset; pop only a valid head
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_pop || head_valid);
    end
  end

  // Add the pipeline flops of the data wire
  if (FORWARD_STAGES == 0) begin : g_forward_direct
    assign rx_valid     = tx_valid;
    assign rx_data      = tx_data;
    assign forward_held = '0;
  end else begin : g_forward
    logic [FORWARD_STAGES-1:0]            valid_r;
    logic [FORWARD_STAGES-1:0][WIDTH-1:0] data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= '0;
      end else begin
        valid_r[0] <= tx_valid;
        for (int unsigned s = 1; s < FORWARD_STAGES; s++) begin
          valid_r[s] <= valid_r[s-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      data_r[0] <= tx_data;
      for (int unsigned s = 1; s < FORWARD_STAGES; s++) begin
        data_r[s] <= data_r[s-1];
      end
    end

    always_comb begin
      forward_held = '0;
      for (int unsigned s = 0; s < FORWARD_STAGES; s++) begin
        forward_held = forward_held + SUM_W'(valid_r[s]);
      end
    end

    assign rx_valid = valid_r[FORWARD_STAGES-1];
    assign rx_data  = data_r[FORWARD_STAGES-1];
  end

  // Add the pipeline flops of the credit wire
  if (RETURN_STAGES == 0) begin : g_return_direct
    assign tx_credit   = rx_credit;
    assign return_held = '0;
  end else begin : g_return
    logic [RETURN_STAGES-1:0] credit_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r <= '0;
      end else begin
        credit_r[0] <= rx_credit;
        for (int unsigned s = 1; s < RETURN_STAGES; s++) begin
          credit_r[s] <= credit_r[s-1];
        end
      end
    end

    always_comb begin
      return_held = '0;
      for (int unsigned s = 0; s < RETURN_STAGES; s++) begin
        return_held = return_held + SUM_W'(credit_r[s]);
      end
    end

    assign tx_credit = credit_r[RETURN_STAGES-1];
  end

  // Count the receiver's entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + SUM_W'(rx_valid) - SUM_W'(i_pop);
    end
  end

  // Delay each send and each pop by the wire's latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r   <= '0;
      popped_r <= '0;
    end else begin
      sent_r   <= FORWARD_LATENCY'({sent_r, send});
      popped_r <= RETURN_LATENCY'({popped_r, i_pop});
    end
  end

  // Sum the transfers on the data wire (drive flop and pipeline flops) and the credits on
  // their way back (receiver's credit flop, pipeline flops and the sender's capture flop)
  assign on_wire   = SUM_W'(tx_valid) + forward_held;
  assign returning = SUM_W'(rx_credit) + return_held + SUM_W'(u_tx.credit_r);
  assign quiet     = on_wire == '0 && held_r == '0 && returning == '0;

  // Follow one sent transfer, chosen freely, with the transfers sent before it that are
  // still in the channel counted ahead of it
  assign take      = send && i_pick && !track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
      ahead_r <= '0;
    end else if (take) begin
      track_r      <= 1'b1;
      track_data_r <= i_data;
      ahead_r      <= on_wire + held_r - SUM_W'(i_pop);
    end else if (track_r && i_pop) begin
      track_r <= ahead_r != '0;
      ahead_r <= ahead_r - 1'b1;
    end
  end

  // Mark a chosen transfer that had older ones ahead, and a sender that spent every credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deep_r  <= 1'b0;
      spent_r <= 1'b0;
    end else begin
      if (take) begin
        deep_r <= on_wire + held_r - SUM_W'(i_pop) >= SUM_W'(CREDITS - 1);
      end
      if (u_tx.count_r == '0) begin
        spent_r <= 1'b1;
      end
    end
  end

  // No transfer reaches a full receiver, and the receiver's count is its entries
  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !rx_valid || held_r < SUM_W'(CREDITS));
  a_receiver_count :
  assert property (@(posedge i_clk) !i_rst_n || SUM_W'(u_rx.count_r) == held_r);
  a_head_valid :
  assert property (@(posedge i_clk) !i_rst_n || head_valid == (held_r != '0));

  // The receiver's entries are its capture flop and its storage. The capture flop enters the
  // storage only with room, and the head bypasses the storage only while it is empty.
  a_receiver_split :
  assert property (@(posedge i_clk) !i_rst_n ||
      SUM_W'(u_rx.stored_r) + SUM_W'(u_rx.capture_valid_r) == held_r);
  a_store_room :
  assert property (@(posedge i_clk) !i_rst_n || !u_rx.store ||
      SUM_W'(u_rx.stored_r) < SUM_W'(CREDITS));
  a_bypass_empty :
  assert property (@(posedge i_clk) !i_rst_n || u_rx.sel_r[CREDITS] == (u_rx.stored_r == '0));

  // A transfer and a credit each cross their wire in a fixed time
  a_arrives :
  assert property (@(posedge i_clk) !i_rst_n || rx_valid == sent_r[FORWARD_LATENCY-1]);
  a_credit_returns :
  assert property (@(posedge i_clk) !i_rst_n || u_tx.credit_r == popped_r[RETURN_LATENCY-1]);

  // Every credit is in exactly one place
  a_conserved :
  assert property (@(posedge i_clk) !i_rst_n ||
      SUM_W'(u_tx.count_r) + on_wire + SUM_W'(u_rx.count_r) + returning == SUM_W'(CREDITS));

  // A quiet channel has every credit home, and the idle flags say so
  a_quiet_full :
  assert property (@(posedge i_clk) !i_rst_n || !quiet || SUM_W'(u_tx.count_r) == SUM_W'(CREDITS));
  a_idle_flags :
  assert property (@(posedge i_clk) !i_rst_n ||
      quiet == (tx_idle && rx_empty && forward_held == '0 && return_held == '0));

  // The chosen transfer stays in the channel behind the older ones and leaves with its data
  a_tracked_held :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || ahead_r < on_wire + held_r);
  a_order :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || ahead_r != '0 || !head_valid ||
      head_data == track_data_r);

  // Reach a spent sender, a full receiver, a deep transfer leaving, a chosen transfer leaving by
  // the bypass, a storage pop beside a store and a refilled count
  c_spent :
  cover property (@(posedge i_clk) i_rst_n && u_tx.count_r == '0);
  c_full :
  cover property (@(posedge i_clk) i_rst_n && held_r == SUM_W'(CREDITS));
  c_deep_leaves :
  cover property (@(posedge i_clk) i_rst_n && track_r && deep_r && ahead_r == '0 && i_pop);
  c_bypass_leaves :
  cover property (@(posedge i_clk) i_rst_n && track_r && ahead_r == '0 && u_rx.bypass_pop);
  c_store_beside_pop :
  cover property (@(posedge i_clk) i_rst_n && u_rx.store && u_rx.i_pop && !u_rx.bypass_pop &&
      u_rx.stored_r == SUM_W'(CREDITS - 1));
  c_refilled :
  cover property (@(posedge i_clk) i_rst_n && spent_r && quiet);

endmodule
