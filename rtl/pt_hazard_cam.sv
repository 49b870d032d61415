// Hazard CAM

module pt_hazard_cam
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Pass in P1
  input line_addr_t i_addr,
  input set_t       i_set,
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

  // Retention-queue lines, the ways its select passes hold and their victims
  input logic       [RETQ_DEPTH-1:0] i_retq_valid,
  input line_addr_t [RETQ_DEPTH-1:0] i_retq_addr,
  input logic       [RETQ_DEPTH-1:0] i_retq_resv_valid,
  input set_t       [RETQ_DEPTH-1:0] i_retq_resv_set,
  input way_t       [RETQ_DEPTH-1:0] i_retq_resv_way,
  input logic       [RETQ_DEPTH-1:0] i_retq_victim_valid,
  input line_addr_t [RETQ_DEPTH-1:0] i_retq_victim_addr,

  // Set-walker holds: ways, and the lines being removed
  input logic       [WALK_HOLDS-1:0] i_hold_valid,
  input set_t       [WALK_HOLDS-1:0] i_hold_set,
  input way_t       [WALK_HOLDS-1:0] i_hold_way,
  input logic       [WALK_HOLDS-1:0] i_hold_addr_valid,
  input line_addr_t [WALK_HOLDS-1:0] i_hold_addr,

  // WBB entries not yet handed to the memory port
  input logic       [NUM_WBB-1:0] i_wbb_valid,
  input line_addr_t [NUM_WBB-1:0] i_wbb_addr,

  // Victim read-outs whose data has not reached the WBB
  input logic       [READOUT_DEPTH-1:0] i_readout_valid,
  input line_addr_t [READOUT_DEPTH-1:0] i_readout_addr,

  // Replay-queue entries
  input logic       [REPLAY_DEPTH-1:0] i_replay_valid,
  input line_addr_t [REPLAY_DEPTH-1:0] i_replay_addr,

  // Older passes: requests and probes in P2 and P3, the victim chosen in P3, installs in P2
  // and P3
  input logic       i_p2_req,
  input line_addr_t i_p2_addr,
  input logic       i_p3_req,
  input line_addr_t i_p3_addr,
  input logic       i_p3_select,
  input set_t       i_p3_select_set,
  input way_t       i_p3_select_way,
  input logic       i_p3_victim,
  input line_addr_t i_p3_victim_addr,
  input logic       i_p2_install,
  input set_t       i_p2_install_set,
  input way_t       i_p2_install_way,
  input logic       i_p3_install,
  input set_t       i_p3_install_set,
  input way_t       i_p3_install_way,

  // P1 results: the way is reserved or being installed, the way is held by the walker, the
  // line has a valid MSHR
  output logic o_way_busy,
  output logic o_way_held,
  output logic o_line_busy,

  // P2 results
  output logic      o_mshr_hit,
  output mshr_idx_t o_mshr_idx,
  output logic      o_victim_hit,
  output logic      o_wbb_hit,
  output logic      o_replay_hit,
  output logic      o_retq_hit,
  output logic      o_hold_hit,
  output logic      o_older_p2,
  output logic      o_older_p3,
  output logic      o_way_resv,
  output way_mask_t o_resv_ways,
  output way_mask_t o_held_ways
);

  logic      [    NUM_MSHR-1:0] mshr_match;
  logic      [    NUM_MSHR-1:0] victim_match;
  logic      [     NUM_WBB-1:0] wbb_match;
  logic      [READOUT_DEPTH-1:0] readout_match;
  logic      [REPLAY_DEPTH-1:0] replay_match;
  logic      [  RETQ_DEPTH-1:0] retq_match;
  logic      [  RETQ_DEPTH-1:0] retq_victim_match;
  logic      [  RETQ_DEPTH-1:0] retq_resv_in_set;
  logic      [  RETQ_DEPTH-1:0] retq_resv_way_match;
  logic      [  WALK_HOLDS-1:0] hold_in_set;
  logic      [  WALK_HOLDS-1:0] hold_way_match;
  logic      [  WALK_HOLDS-1:0] hold_addr_match;
  logic      [    NUM_MSHR-1:0] resv_in_set;
  way_mask_t                    held_ways;
  way_mask_t                    resv_ways;
  logic      [    NUM_MSHR-1:0] resv_way_match;
  logic      [    NUM_MSHR-1:0] mshr_match_r;
  logic                         p3_select_here;
  logic                         older_p2;
  logic                         older_p3;
  logic                         way_resv;

  // Compare with registered entries
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      mshr_match[m]     = i_mshr_valid[m] && (i_mshr_addr[m] == i_addr);
      victim_match[m]   = i_victim_valid[m] && (i_victim_addr[m] == i_addr);
      resv_in_set[m]    = i_resv_valid[m] && (i_resv_set[m] == i_set);
      resv_way_match[m] = resv_in_set[m] && (i_resv_way[m] == i_way);
    end
    for (int q = 0; q < RETQ_DEPTH; q++) begin
      retq_match[q]          = i_retq_valid[q] && (i_retq_addr[q] == i_addr);
      retq_victim_match[q]   = i_retq_victim_valid[q] && (i_retq_victim_addr[q] == i_addr);
      retq_resv_in_set[q]    = i_retq_resv_valid[q] && (i_retq_resv_set[q] == i_set);
      retq_resv_way_match[q] = retq_resv_in_set[q] && (i_retq_resv_way[q] == i_way);
    end
    for (int h = 0; h < WALK_HOLDS; h++) begin
      hold_in_set[h]     = i_hold_valid[h] && (i_hold_set[h] == i_set);
      hold_way_match[h]  = hold_in_set[h] && (i_hold_way[h] == i_way);
      hold_addr_match[h] = i_hold_addr_valid[h] && (i_hold_addr[h] == i_addr);
    end
    for (int b = 0; b < NUM_WBB; b++) begin
      wbb_match[b] = i_wbb_valid[b] && (i_wbb_addr[b] == i_addr);
    end
    for (int v = 0; v < READOUT_DEPTH; v++) begin
      readout_match[v] = i_readout_valid[v] && (i_readout_addr[v] == i_addr);
    end
    // A pass from the replay queue has no older entry of its line left in the queue, and
    // must not wait for the younger ones queued behind it
    for (int r = 0; r < REPLAY_DEPTH; r++) begin
      replay_match[r] = i_replay_valid[r] && (i_replay_addr[r] == i_addr) && !i_from_replay;
    end
  end

  assign p3_select_here = i_p3_select && (i_p3_select_set == i_set);

  // Ways whose data has left or is leaving for a pending install: reserved by an MSHR or the
  // retention queue, or chosen by the select pass in P3. Victim selection also keeps off the
  // ways the walker holds.
  always_comb begin
    held_ways = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (resv_in_set[m]) held_ways[i_resv_way[m]] = 1'b1;
    end
    for (int q = 0; q < RETQ_DEPTH; q++) begin
      if (retq_resv_in_set[q]) held_ways[i_retq_resv_way[q]] = 1'b1;
    end
    if (p3_select_here) held_ways[i_p3_select_way] = 1'b1;
    resv_ways = held_ways;
    for (int h = 0; h < WALK_HOLDS; h++) begin
      if (hold_in_set[h]) resv_ways[i_hold_way[h]] = 1'b1;
    end
  end

  // The way of the pass is reserved for an install, or an install has just written it
  assign way_resv = (|resv_way_match) || (|retq_resv_way_match) ||
      (p3_select_here && (i_p3_select_way == i_way));
  assign o_way_busy = way_resv ||
      (i_p2_install && (i_p2_install_set == i_set) && (i_p2_install_way == i_way)) ||
      (i_p3_install && (i_p3_install_set == i_set) && (i_p3_install_way == i_way));
  assign o_way_held = |hold_way_match;

  assign older_p2 = i_p2_req && (i_p2_addr == i_addr);
  assign older_p3 = i_p3_req && (i_p3_addr == i_addr);
  // Only an MSHR of the line makes a walker operation wait. A request of the line in P2 or P3
  // passed P1 after the walker raised its address, so it replays, and a probe has an MSHR.
  assign o_line_busy = |mshr_match;

  // Register for P2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_match_r <= '0;
      o_victim_hit <= 1'b0;
      o_wbb_hit    <= 1'b0;
      o_replay_hit <= 1'b0;
      o_retq_hit   <= 1'b0;
      o_hold_hit   <= 1'b0;
      o_older_p2   <= 1'b0;
      o_older_p3   <= 1'b0;
      o_way_resv   <= 1'b0;
      o_resv_ways  <= '0;
      o_held_ways  <= '0;
    end else begin
      mshr_match_r <= mshr_match;
      o_victim_hit <= (|victim_match) || (|retq_victim_match) || (|readout_match) ||
          (i_p3_victim && (i_p3_victim_addr == i_addr));
      o_wbb_hit    <= |wbb_match;
      o_replay_hit <= |replay_match;
      o_retq_hit   <= |retq_match;
      o_hold_hit   <= |hold_addr_match;
      o_older_p2   <= older_p2;
      o_older_p3   <= older_p3;
      o_way_resv   <= way_resv;
      o_resv_ways  <= resv_ways;
      o_held_ways  <= held_ways;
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

  // No two valid MSHRs hold one line
  logic mshr_shared;

  always_comb begin
    mshr_shared = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      for (int n = m + 1; n < NUM_MSHR; n++) begin
        mshr_shared |= i_mshr_valid[m] && i_mshr_valid[n] && i_mshr_addr[m] == i_mshr_addr[n];
      end
    end
  end

  a_mshr_line_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mshr_shared);
`endif

endmodule
