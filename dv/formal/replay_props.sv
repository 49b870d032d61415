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
  input logic      [REPLAY_W-1:0] free_idx,

  // Entry state, for the invariants that make the proof inductive
  input logic      [REPLAY_DEPTH-1:0]                   valid_r,
  input logic      [REPLAY_DEPTH-1:0]                   issued_r,
  input logic      [REPLAY_DEPTH-1:0][REPLAY_DEPTH-1:0] older_r,
  input logic      [REPLAY_DEPTH-1:0][REPLAY_DEPTH-1:0] depends_r,
  input line_req_t [REPLAY_DEPTH-1:0]                   req_r
);

  localparam int unsigned SEQ_W = REPLAY_W + 2;

  logic                                     started_r = 1'b0;
  line_addr_t                               chosen;
  logic       [REPLAY_DEPTH-1:0]            held_r;
  logic       [REPLAY_DEPTH-1:0]            sent_r;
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
      assume (!(i_requeue || i_done) || (held_r[i_entry_idx] && sent_r[i_entry_idx]));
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
      sent_r     <= '0;
      pushed_r   <= '0;
      finished_r <= '0;
    end else begin
      if (i_issue) sent_r[o_issue_idx] <= 1'b1;
      if (i_requeue) sent_r[i_entry_idx] <= 1'b0;
      if (i_done) begin
        held_r[i_entry_idx] <= 1'b0;
        sent_r[i_entry_idx] <= 1'b0;
        if (of_line_r[i_entry_idx]) finished_r <= finished_r + 1'b1;
      end
      if (i_push) begin
        held_r[free_idx]    <= 1'b1;
        sent_r[free_idx]    <= 1'b0;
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
      !i_rst_n || !o_issue_valid || (held_r[o_issue_idx] && !sent_r[o_issue_idx]));
  a_offer_order :
  assert property (@(posedge i_clk) !i_rst_n || !o_issue_valid || !of_line_r[o_issue_idx] ||
      seq_r[o_issue_idx] == finished_r);
  a_done_order :
  assert property (@(posedge i_clk) !i_rst_n || !i_done || !of_line_r[i_entry_idx] ||
      seq_r[i_entry_idx] == finished_r);
  a_offer_req :
  assert property (@(posedge i_clk) !i_rst_n || !o_issue_valid ||
      (o_issue_req.addr == chosen) == of_line_r[o_issue_idx]);

  // Invariants: the harness follows the queue's own valid and issued bits, an entry waits
  // for exactly the older valid entries of its line, the age order of the valid entries is
  // strict and total, and an entry's number on the chosen line counts the older entries of
  // that line still held
  logic [REPLAY_DEPTH-1:0]            line_held;
  logic [REPLAY_DEPTH-1:0][SEQ_W-1:0] ahead;
  logic [       SEQ_W-1:0]            line_count;

  always_comb begin
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      line_held[r] = valid_r[r] && of_line_r[r];
    end
    line_count = SEQ_W'($countones(line_held));
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      ahead[r] = SEQ_W'($countones(line_held & older_r[r]));
    end
  end

  a_held_valid :
  assert property (@(posedge i_clk) !i_rst_n || held_r == valid_r);
  a_sent_issued :
  assert property (@(posedge i_clk) !i_rst_n || sent_r == (issued_r & valid_r));
  a_line_count :
  assert property (@(posedge i_clk) !i_rst_n || line_count == SEQ_W'(pushed_r - finished_r));

  a_offer_first :
  assert property (@(posedge i_clk) !i_rst_n || !o_issue_valid ||
      (depends_r[o_issue_idx] & valid_r) == '0);

  for (genvar r = 0; r < REPLAY_DEPTH; r++) begin : g_entry
    a_sent_first :
    assert property (@(posedge i_clk) !i_rst_n || !sent_r[r] || (depends_r[r] & valid_r) == '0);
    a_of_line :
    assert property (@(posedge i_clk) !i_rst_n || !valid_r[r] ||
        of_line_r[r] == (req_r[r].addr == chosen));
    a_line_low :
    assert property (@(posedge i_clk) !i_rst_n || !valid_r[r] ||
        req_r[r].addr[LINE_ADDR_W-1:1] == chosen[LINE_ADDR_W-1:1]);
    a_seq_ahead :
    assert property (@(posedge i_clk) !i_rst_n || !line_held[r] ||
        SEQ_W'(seq_r[r] - finished_r) == ahead[r]);
    a_self :
    assert property (@(posedge i_clk) !i_rst_n || !valid_r[r] || !older_r[r][r]);

    for (genvar c = 0; c < REPLAY_DEPTH; c++) begin : g_pair
      if (c != r) begin : g_other
        a_total :
        assert property (@(posedge i_clk) !i_rst_n || !valid_r[r] || !valid_r[c] ||
            older_r[r][c] != older_r[c][r]);
        a_depends :
        assert property (@(posedge i_clk) !i_rst_n || !valid_r[r] || !valid_r[c] ||
            depends_r[r][c] == (older_r[r][c] && req_r[r].addr == req_r[c].addr));
      end
    end
  end

endmodule

bind pt_replay_queue replay_props u_props (.*);
