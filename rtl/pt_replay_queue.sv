// Replay queue

module pt_replay_queue
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Entries for the hazard CAM
  output logic       [REPLAY_DEPTH-1:0] o_valid,
  output line_addr_t [REPLAY_DEPTH-1:0] o_addr,
  output logic       [      REPLAY_W:0] o_count,

  // Oldest ready entry to the arbiter, with the resources its pass takes
  output logic                      o_issue_valid,
  output logic       [REPLAY_W-1:0] o_issue_idx,
  output line_req_t                 o_issue_req,
  output pass_need_t                o_issue_need,
  input  logic                      i_issue,

  // P3 outcomes: a new request queued, an issued entry replaying again or done
  input logic                     i_push,
  input line_req_t                i_push_req,
  input logic                     i_requeue,
  input logic                     i_done,
  input logic      [REPLAY_W-1:0] i_entry_idx,

  // A resource was released
  input logic i_wake
);

  line_req_t  [REPLAY_DEPTH-1:0]                                     req_r;
  pass_need_t [REPLAY_DEPTH-1:0]                                     need_r;
  logic       [REPLAY_DEPTH-1:0]                                     valid_r;
  logic       [REPLAY_DEPTH-1:0]                                     issued_r;
  logic       [REPLAY_DEPTH-1:0][   BACKOFF_W-1:0]                   backoff_r;
  logic       [REPLAY_DEPTH-1:0][REPLAY_DEPTH-1:0]                   older_r;
  logic       [REPLAY_DEPTH-1:0][REPLAY_DEPTH-1:0]                   depends_r;
  // Picks without and with a wake, each for no change, a completion, an issue, and both
  logic       [             1:0][             3:0][REPLAY_DEPTH-1:0] eligible;
  logic       [             1:0][             3:0]                   pick_valid;
  logic       [             1:0][             3:0][    REPLAY_W-1:0] pick_idx;
  pass_need_t [             1:0][             3:0]                   pick_need;
  logic       [             1:0][             1:0]                   pick_done_valid;
  logic       [             1:0][             1:0][    REPLAY_W-1:0] pick_done_idx;
  pass_need_t [             1:0][             1:0]                   pick_done_need;
  logic       [             1:0]                                     pick_late_valid;
  logic       [             1:0][    REPLAY_W-1:0]                   pick_late_idx;
  pass_need_t [             1:0]                                     pick_late_need;
  logic                                                              issue_valid_r;
  logic       [    REPLAY_W-1:0]                                     issue_idx_r;
  pass_need_t                                                        issue_need_r;
  logic       [    REPLAY_W-1:0]                                     free_idx;
  logic                                                              free_found;
  logic       [REPLAY_DEPTH-1:0]                                     push_depends;

  // Oldest of a set of entries
  function automatic logic [REPLAY_W-1:0] oldest_of(
      input logic [REPLAY_DEPTH-1:0] set, input logic [REPLAY_DEPTH-1:0][REPLAY_DEPTH-1:0] older);
    logic [REPLAY_W-1:0] idx;
    idx = '0;
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      if (set[r] && ((older[r] & set) == '0)) idx = REPLAY_W'(r);
    end
    return idx;
  endfunction

  // Entry view
  always_comb begin
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      o_addr[r] = req_r[r].addr;
    end
  end

  assign o_valid = valid_r;
  assign o_count = (REPLAY_W + 1)'($countones(valid_r));

  // Pick the entry to offer in the next cycle: the oldest whose back-off ends and that no
  // older entry of its line blocks, from the next state. A pushed or requeued entry starts a
  // back-off, and an issued one is never ready, so neither can be picked. The completion of
  // an entry, which frees the entries of its line, the issue of the entry offered now and a
  // wake come late, so the pick is made for each of the eight cases and they only choose,
  // which keeps the arbiter's candidate in flops.
  always_comb begin
    logic [             1:0][REPLAY_DEPTH-1:0] ready;
    logic [REPLAY_DEPTH-1:0]                   done_vec;
    logic [REPLAY_DEPTH-1:0]                   offered;
    done_vec = REPLAY_DEPTH'(1) << i_entry_idx;
    offered  = issue_valid_r ? (REPLAY_DEPTH'(1) << issue_idx_r) : '0;
    for (int w = 0; w < 2; w++) begin
      for (int r = 0; r < REPLAY_DEPTH; r++) begin
        ready[w][r]       = valid_r[r] && !issued_r[r] && (w == 1 || backoff_r[r] <= BACKOFF_W'(1));
        eligible[w][0][r] = ready[w][r] && ((depends_r[r] & valid_r) == '0);
        eligible[w][1][r] = ready[w][r] && ((depends_r[r] & valid_r & ~done_vec) == '0);
      end
      eligible[w][2] = eligible[w][0] & ~offered;
      eligible[w][3] = eligible[w][1] & ~offered;
      // Take each pick's resources by its one-hot vector rather than its index, so that the
      // late selects stay behind the multiplexers
      for (int c = 0; c < 4; c++) begin
        pick_valid[w][c] = |eligible[w][c];
        pick_idx[w][c]   = oldest_of(eligible[w][c], older_r);
        pick_need[w][c]  = '0;
        for (int r = 0; r < REPLAY_DEPTH; r++) begin
          if (eligible[w][c][r] && ((older_r[r] & eligible[w][c]) == '0)) begin
            pick_need[w][c] |= need_r[r];
          end
        end
      end
    end
  end

  // Select the pick by the completion, then by the wake, and last by the grant, which comes
  // latest, so that it drives one multiplexer a bit
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int g = 0; g < 2; g++) begin
        pick_done_valid[w][g] = pick_valid[w][{g[0], i_done}];
        pick_done_idx[w][g]   = pick_idx[w][{g[0], i_done}];
        pick_done_need[w][g]  = pick_need[w][{g[0], i_done}];
      end
    end
    for (int g = 0; g < 2; g++) begin
      pick_late_valid[g] = i_wake ? pick_done_valid[1][g] : pick_done_valid[0][g];
      pick_late_idx[g]   = i_wake ? pick_done_idx[1][g] : pick_done_idx[0][g];
      pick_late_need[g]  = i_wake ? pick_done_need[1][g] : pick_done_need[0][g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      issue_idx_r   <= '0;
    end else begin
      issue_valid_r <= i_issue ? pick_late_valid[1] : pick_late_valid[0];
      issue_idx_r   <= i_issue ? pick_late_idx[1] : pick_late_idx[0];
    end
  end

  always_ff @(posedge i_clk) begin
    issue_need_r <= i_issue ? pick_late_need[1] : pick_late_need[0];
  end

  assign o_issue_valid = issue_valid_r;
  assign o_issue_idx   = issue_idx_r;
  assign o_issue_req   = req_r[issue_idx_r];
  assign o_issue_need  = issue_need_r;

  // Find a free entry for a push
  always_comb begin
    free_idx   = '0;
    free_found = 1'b0;
    for (int r = REPLAY_DEPTH - 1; r >= 0; r--) begin
      if (!valid_r[r]) begin
        free_idx   = REPLAY_W'(r);
        free_found = 1'b1;
      end
    end
  end

  // Compare a pushed request with the entries of its line
  always_comb begin
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      push_depends[r] = valid_r[r] && (req_r[r].addr == i_push_req.addr);
    end
  end

  // Update entry state
  // The P3 outcomes come late, so they reach only the valid and issued bits and the back-off
  // of the entry they name. A free entry loads its order and back-off in every cycle, so a push
  // only sets its valid bit. A finished entry leaves the order of the others one cycle after
  // its valid bit drops, and every reader masks the order with the valid bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      issued_r  <= '0;
      backoff_r <= '0;
      older_r   <= '0;
      depends_r <= '0;
    end else begin
      for (int r = 0; r < REPLAY_DEPTH; r++) begin
        if (!valid_r[r]) begin
          issued_r[r]  <= 1'b0;
          backoff_r[r] <= BACKOFF_W'(REPLAY_BACKOFF);
          older_r[r]   <= valid_r;
          depends_r[r] <= push_depends;
        end else begin
          if (i_wake) begin
            backoff_r[r] <= '0;
          end else if (backoff_r[r] != '0) begin
            backoff_r[r] <= backoff_r[r] - 1'b1;
          end
          older_r[r]   <= older_r[r] & valid_r;
          depends_r[r] <= depends_r[r] & valid_r;
        end
      end

      if (i_issue) issued_r[issue_idx_r] <= 1'b1;

      if (i_requeue) begin
        issued_r[i_entry_idx]  <= 1'b0;
        backoff_r[i_entry_idx] <= BACKOFF_W'(REPLAY_BACKOFF);
      end

      if (i_done) begin
        valid_r[i_entry_idx] <= 1'b0;
      end

      if (i_push) begin
        valid_r[free_idx] <= 1'b1;
      end
    end
  end

  // Load the request into the entry that a push takes
  always_ff @(posedge i_clk) begin
    if (!valid_r[free_idx]) begin
      req_r[free_idx]  <= i_push_req;
      need_r[free_idx] <= req_need(i_push_req);
    end
  end

`ifndef SYNTHESIS
  // Pushes only into a free entry, credits guarantee one
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> free_found);

  // Issue only a ready entry
  a_issue_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_issue_valid);

  // Replay and completion only for an issued entry
  a_entry_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_requeue || i_done) |-> (valid_r[i_entry_idx] && issued_r[i_entry_idx]));

  // One outcome per cycle
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_push, i_requeue, i_done}));

  // The offered entry is the oldest ready entry of the current state, with its own resources
  logic [REPLAY_DEPTH-1:0] ready_now;

  always_comb begin
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      ready_now[r] = valid_r[r] && !issued_r[r] && (backoff_r[r] == '0) &&
          ((depends_r[r] & valid_r) == '0);
    end
  end

  a_offer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid_r == (|ready_now));
  a_offer_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> issue_idx_r == oldest_of(
      ready_now, older_r
  ));
  a_offer_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> issue_need_r == req_need(
      req_r[issue_idx_r]
  ));

  // At most one issued entry per line
  for (genvar r = 0; r < REPLAY_DEPTH; r++) begin : g_check
    a_line_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (valid_r[r] && issued_r[r]) |-> ((depends_r[r] & valid_r) == '0));

    // Among the valid entries the age order is strict and total, and an entry waits only for
    // older entries of its own line
    a_order_self :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[r] |-> !older_r[r][r]);

    a_depends_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[r] |-> (depends_r[r] & valid_r & ~older_r[r]) == '0);

    for (genvar c = 0; c < REPLAY_DEPTH; c++) begin : g_pair
      if (c != r) begin : g_other
        a_order_total :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            valid_r[r] && valid_r[c] |-> older_r[r][c] != older_r[c][r]);

        a_depends_line :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            valid_r[r] && valid_r[c] && depends_r[r][c] |-> req_r[r].addr == req_r[c].addr);

        // An entry waits for every older entry of its line
        a_depends_every :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            valid_r[r] && valid_r[c] && older_r[r][c] && req_r[r].addr == req_r[c].addr |->
            depends_r[r][c]);
      end
    end
  end

  // Count the older entries of each entry's line; an entry is offered, issued and finished
  // only when none is left
  logic [REPLAY_DEPTH-1:0][REPLAY_W:0] ahead_r;
  logic [      REPLAY_W:0]             push_ahead;

  always_comb begin
    push_ahead = '0;
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      push_ahead += (REPLAY_W + 1)'(valid_r[r] && req_r[r].addr == i_push_req.addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      for (int r = 0; r < REPLAY_DEPTH; r++) begin
        if (i_done && valid_r[r] && r != int'(i_entry_idx) &&
            req_r[r].addr == req_r[i_entry_idx].addr && ahead_r[r] != '0) begin
          ahead_r[r] <= ahead_r[r] - 1'b1;
        end
      end
      if (i_push) begin
        ahead_r[free_idx] <= push_ahead;
      end
    end
  end

  a_offer_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> ahead_r[issue_idx_r] == '0);

  a_done_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> ahead_r[i_entry_idx] == '0);
`endif

endmodule
