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

  // Oldest ready entry to the arbiter
  output logic                     o_issue_valid,
  output logic      [REPLAY_W-1:0] o_issue_idx,
  output line_req_t                o_issue_req,
  input  logic                     i_issue,

  // P3 outcomes: a new request queued, an issued entry replaying again or done
  input logic                     i_push,
  input line_req_t                i_push_req,
  input logic                     i_requeue,
  input logic                     i_done,
  input logic      [REPLAY_W-1:0] i_entry_idx,

  // A resource was released
  input logic i_wake
);

  line_req_t [REPLAY_DEPTH-1:0]                   req_r;
  logic      [REPLAY_DEPTH-1:0]                   valid_r;
  logic      [REPLAY_DEPTH-1:0]                   issued_r;
  logic      [REPLAY_DEPTH-1:0][   BACKOFF_W-1:0] backoff_r;
  logic      [REPLAY_DEPTH-1:0][REPLAY_DEPTH-1:0] older_r;
  logic      [REPLAY_DEPTH-1:0][REPLAY_DEPTH-1:0] depends_r;
  logic      [REPLAY_DEPTH-1:0]                   eligible;
  logic      [REPLAY_DEPTH-1:0]                   oldest;
  logic      [    REPLAY_W-1:0]                   free_idx;
  logic                                           free_found;

  // Entry view
  always_comb begin
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      o_addr[r] = req_r[r].addr;
    end
  end

  assign o_valid = valid_r;
  assign o_count = (REPLAY_W + 1)'($countones(valid_r));

  // Pick the oldest entry whose back-off ended and that no older entry of its line blocks
  always_comb begin
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      eligible[r] = valid_r[r] && !issued_r[r] && (backoff_r[r] == '0) &&
          ((depends_r[r] & valid_r) == '0);
    end
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      oldest[r] = eligible[r] && ((older_r[r] & eligible) == '0);
    end
    o_issue_idx = '0;
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      if (oldest[r]) o_issue_idx = REPLAY_W'(r);
    end
  end

  assign o_issue_valid = |eligible;
  assign o_issue_req   = req_r[o_issue_idx];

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

  // Update entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      issued_r  <= '0;
      backoff_r <= '0;
      older_r   <= '0;
      depends_r <= '0;
    end else begin
      for (int r = 0; r < REPLAY_DEPTH; r++) begin
        if (i_wake) begin
          backoff_r[r] <= '0;
        end else if (backoff_r[r] != '0) begin
          backoff_r[r] <= backoff_r[r] - 1'b1;
        end
      end

      if (i_issue) issued_r[o_issue_idx] <= 1'b1;

      if (i_requeue) begin
        issued_r[i_entry_idx]  <= 1'b0;
        backoff_r[i_entry_idx] <= BACKOFF_W'(REPLAY_BACKOFF);
      end

      // Drop a finished entry from the order of the others, since its slot is reused
      if (i_done) begin
        valid_r[i_entry_idx]  <= 1'b0;
        issued_r[i_entry_idx] <= 1'b0;
        for (int r = 0; r < REPLAY_DEPTH; r++) begin
          older_r[r][i_entry_idx]   <= 1'b0;
          depends_r[r][i_entry_idx] <= 1'b0;
        end
      end

      if (i_push) begin
        valid_r[free_idx]   <= 1'b1;
        issued_r[free_idx]  <= 1'b0;
        backoff_r[free_idx] <= BACKOFF_W'(REPLAY_BACKOFF);
        older_r[free_idx]   <= valid_r;
        for (int r = 0; r < REPLAY_DEPTH; r++) begin
          depends_r[free_idx][r] <= valid_r[r] && (req_r[r].addr == i_push_req.addr);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) req_r[free_idx] <= i_push_req;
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

  // At most one issued entry per line
  for (genvar r = 0; r < REPLAY_DEPTH; r++) begin : g_check
    a_line_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (valid_r[r] && issued_r[r]) |-> ((depends_r[r] & valid_r) == '0));
  end
`endif

endmodule
