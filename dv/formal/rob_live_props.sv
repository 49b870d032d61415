// Reorder buffer beat credit

// The beat engine issues a beat once its data is in and the R path has credit. Credit comes
// back when R takes a beat, so a ready beat waits at most one cycle with RREADY high.
module rob_live_props
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_rready,
  input logic             issue,
  input logic             cur_valid_r,
  input logic             data_ready,
  input logic             d_valid_r,
  input logic       [2:0] r_held_r,
  input rob_burst_t       cur_r
);

  logic       started_r = 1'b0;
  logic       beat_ready;
  logic [1:0] stall_r;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Start in reset
  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Count the cycles with RREADY high in which a ready beat does not issue
  assign beat_ready = cur_valid_r && (cur_r.err || data_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !beat_ready || issue) begin
      stall_r <= '0;
    end else if (i_rready && stall_r != 2'd3) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  a_ready_issue :
  assert property (@(posedge i_clk) !i_rst_n || stall_r <= 2'd1);

  // Invariants: a stalled beat has its credit back, and the credit count is the beat in the
  // data stage and the beats in the R queue
  a_stall_credit :
  assert property (@(posedge i_clk) !i_rst_n || stall_r == '0 || r_held_r < 3'd4);
  a_credit :
  assert property (@(posedge i_clk) !i_rst_n || r_held_r == 3'(d_valid_r) + 3'(u_r_fifo.count_r));
  a_credit_range :
  assert property (@(posedge i_clk) !i_rst_n || (r_held_r <= 3'd4 && u_r_fifo.count_r <= 3'd4));

endmodule

bind pt_rob rob_live_props u_live (.*);
