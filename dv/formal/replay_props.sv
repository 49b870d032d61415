// Replay queue line-order properties

module replay_props
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic                     i_clk,
  input logic                     i_rst_n,
  input logic      [  REPLAY_W:0] o_count,
  input logic                     o_issue_valid,
  input logic      [REPLAY_W-1:0] o_issue_idx,
  input line_req_t                o_issue_req,
  input logic                     i_issue,
  input logic                     i_push,
  input line_req_t                i_push_req,
  input logic                     i_requeue,
  input logic                     i_done,
  input logic      [REPLAY_W-1:0] i_entry_idx,
  input logic      [REPLAY_W-1:0] free_idx
);

  localparam int unsigned SEQ_W = REPLAY_W + 2;

  logic                                     started_r = 1'b0;
  line_addr_t                               chosen;
  logic       [REPLAY_DEPTH-1:0]            held_r;
  logic       [REPLAY_DEPTH-1:0]            issued_r;
  logic       [REPLAY_DEPTH-1:0]            of_line_r;
  logic       [REPLAY_DEPTH-1:0][SEQ_W-1:0] seq_r;
  logic       [       SEQ_W-1:0]            pushed_r;
  logic       [       SEQ_W-1:0]            finished_r;

  // Hold a line, chosen freely at the start
  always_ff @(posedge i_clk) chosen <= chosen;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment: reset first; push with room, issue the offered entry, and give one outcome
  // a cycle for an entry issued before. Two lines and no write data keep the search small.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_push || o_count < (REPLAY_W + 1)'(REPLAY_DEPTH));
      assume (!i_issue || o_issue_valid);
      assume (!(i_requeue || i_done) || (held_r[i_entry_idx] && issued_r[i_entry_idx]));
      assume (32'(i_push) + 32'(i_requeue) + 32'(i_done) <= 1);
      assume (i_push_req.addr[LINE_ADDR_W-1:1] == chosen[LINE_ADDR_W-1:1]);
      assume (i_push_req.wdata == '0);
      assume (i_push_req.wmask == '0);
    end
  end

  // Follow every entry, and number the chosen line's entries in push order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= '0;
      issued_r   <= '0;
      pushed_r   <= '0;
      finished_r <= '0;
    end else begin
      if (i_issue) issued_r[o_issue_idx] <= 1'b1;
      if (i_requeue) issued_r[i_entry_idx] <= 1'b0;
      if (i_done) begin
        held_r[i_entry_idx]   <= 1'b0;
        issued_r[i_entry_idx] <= 1'b0;
        if (of_line_r[i_entry_idx]) finished_r <= finished_r + 1'b1;
      end
      if (i_push) begin
        held_r[free_idx]    <= 1'b1;
        issued_r[free_idx]  <= 1'b0;
        of_line_r[free_idx] <= i_push_req.addr == chosen;
        seq_r[free_idx]     <= pushed_r;
        if (i_push_req.addr == chosen) pushed_r <= pushed_r + 1'b1;
      end
    end
  end

  // Entries of one line are offered, issued and finished in push order, one at a time, and
  // the offered entry is held and not issued
  a_push_free :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || !held_r[free_idx]);
  a_offer_held :
  assert property (@(posedge i_clk)
      !i_rst_n || !o_issue_valid || (held_r[o_issue_idx] && !issued_r[o_issue_idx]));
  a_offer_order :
  assert property (@(posedge i_clk) !i_rst_n || !o_issue_valid || !of_line_r[o_issue_idx] ||
      seq_r[o_issue_idx] == finished_r);
  a_done_order :
  assert property (@(posedge i_clk) !i_rst_n || !i_done || !of_line_r[i_entry_idx] ||
      seq_r[i_entry_idx] == finished_r);
  a_offer_req :
  assert property (@(posedge i_clk) !i_rst_n || !o_issue_valid ||
      (o_issue_req.addr == chosen) == of_line_r[o_issue_idx]);

endmodule

bind pt_replay_queue replay_props u_props (.*);
