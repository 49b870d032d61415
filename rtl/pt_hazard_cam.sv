// Hazard CAM

module pt_hazard_cam
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Pass in P1
  input line_addr_t i_addr,
  input way_t       i_way,
  input logic       i_from_replay,

  // MSHR entries and the ways and victims they hold
  input logic       [NUM_MSHR-1:0] i_mshr_valid,
  input line_addr_t [NUM_MSHR-1:0] i_mshr_addr,
  input logic       [NUM_MSHR-1:0] i_resv_valid,
  input set_t       [NUM_MSHR-1:0] i_resv_set,
  input way_t       [NUM_MSHR-1:0] i_resv_way,
  input logic       [NUM_MSHR-1:0] i_victim_valid,
  input line_addr_t [NUM_MSHR-1:0] i_victim_addr,

  // WBB entries not yet handed to the memory port
  input logic       [NUM_WBB-1:0] i_wbb_valid,
  input line_addr_t [NUM_WBB-1:0] i_wbb_addr,

  // Replay-queue entries
  input logic       [REPLAY_DEPTH-1:0] i_replay_valid,
  input line_addr_t [REPLAY_DEPTH-1:0] i_replay_addr,

  // Older passes: requests in P2 and P3, the victim chosen in P3, installs in P2 and P3
  input logic       i_p2_req,
  input line_addr_t i_p2_addr,
  input logic       i_p3_req,
  input line_addr_t i_p3_addr,
  input logic       i_p3_select,
  input way_t       i_p3_select_way,
  input logic       i_p3_victim,
  input line_addr_t i_p3_victim_addr,
  input logic       i_p2_install,
  input line_addr_t i_p2_install_addr,
  input way_t       i_p2_install_way,
  input logic       i_p3_install,
  input line_addr_t i_p3_install_addr,
  input way_t       i_p3_install_way,

  // P1 result: the way is reserved or being installed
  output logic o_way_busy,

  // P2 results
  output logic      o_mshr_hit,
  output mshr_idx_t o_mshr_idx,
  output logic      o_victim_hit,
  output logic      o_wbb_hit,
  output logic      o_replay_hit,
  output logic      o_older_p2,
  output logic      o_older_p3,
  output way_mask_t o_resv_ways
);

  set_t                         set;
  logic      [    NUM_MSHR-1:0] mshr_match;
  logic      [    NUM_MSHR-1:0] victim_match;
  logic      [     NUM_WBB-1:0] wbb_match;
  logic      [REPLAY_DEPTH-1:0] replay_match;
  logic      [    NUM_MSHR-1:0] resv_in_set;
  way_mask_t                    resv_ways;
  logic      [    NUM_MSHR-1:0] resv_way_match;
  logic      [    NUM_MSHR-1:0] mshr_match_r;

  assign set = addr_set(i_addr);

  // Compare with registered entries
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      mshr_match[m]     = i_mshr_valid[m] && (i_mshr_addr[m] == i_addr);
      victim_match[m]   = i_victim_valid[m] && (i_victim_addr[m] == i_addr);
      resv_in_set[m]    = i_resv_valid[m] && (i_resv_set[m] == set);
      resv_way_match[m] = resv_in_set[m] && (i_resv_way[m] == i_way);
    end
    for (int b = 0; b < NUM_WBB; b++) begin
      wbb_match[b] = i_wbb_valid[b] && (i_wbb_addr[b] == i_addr);
    end
    // A pass from the replay queue has no older entry of its line left in the queue, and
    // must not wait for the younger ones queued behind it
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      replay_match[r] = i_replay_valid[r] && (i_replay_addr[r] == i_addr) && !i_from_replay;
    end
  end

  // Collect ways held in this set, including the one chosen by a select pass in P3
  always_comb begin
    resv_ways = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (resv_in_set[m]) resv_ways[i_resv_way[m]] = 1'b1;
    end
    if (i_p3_select && (addr_set(i_p3_addr) == set)) resv_ways[i_p3_select_way] = 1'b1;
  end

  // An invalidation must not touch a way that an install owns or has just written
  assign o_way_busy = (|resv_way_match) || (i_p2_install && (addr_set(
      i_p2_install_addr
  ) == set) && (i_p2_install_way == i_way)) || (i_p3_install && (addr_set(
      i_p3_install_addr
  ) == set) && (i_p3_install_way == i_way));

  // Register for P2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_match_r <= '0;
      o_victim_hit <= 1'b0;
      o_wbb_hit    <= 1'b0;
      o_replay_hit <= 1'b0;
      o_older_p2   <= 1'b0;
      o_older_p3   <= 1'b0;
      o_resv_ways  <= '0;
    end else begin
      mshr_match_r <= mshr_match;
      o_victim_hit <= (|victim_match) || (i_p3_victim && (i_p3_victim_addr == i_addr));
      o_wbb_hit    <= |wbb_match;
      o_replay_hit <= |replay_match;
      o_older_p2   <= i_p2_req && (i_p2_addr == i_addr);
      o_older_p3   <= i_p3_req && (i_p3_addr == i_addr);
      o_resv_ways  <= resv_ways;
    end
  end

  // Encode the matching MSHR, at most one per line
  always_comb begin
    o_mshr_idx = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mshr_match_r[m]) o_mshr_idx |= MSHR_W'(m);
    end
  end

  assign o_mshr_hit = |mshr_match_r;

`ifndef SYNTHESIS
  // One MSHR per line
  a_mshr_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mshr_match_r));
`endif

endmodule
