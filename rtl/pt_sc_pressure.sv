// Set pressure counters and sweep

module pt_sc_pressure
  import pt_pkg::*;
  import pt_sc_pkg::*;
#(
  parameter int unsigned NUM_RD = 1 + SCT_K
) (
  input logic               i_clk,
  input logic               i_rst_n,
  input logic [ALPHA_W-1:0] i_alpha,

  // One saturating update a cycle, from P3, with the counter's value before it, which the
  // pass in P3 carries. The set and value come from flops early in the cycle; the valid and
  // the direction come late and drive only flops here.
  input logic      i_upd_valid,
  input set_t      i_upd_set,
  input pressure_t i_upd_base,
  input logic      i_upd_up,

  // Combinational reads of the counters as written, without the pending update
  input  set_t      [NUM_RD-1:0] i_rd_set,
  output pressure_t [NUM_RD-1:0] o_rd_p,

  // Results of the last completed sweep, the current pressure of its lowest sets, and which
  // of them are destinations under its thresholds
  output sc_sweep_t             o_sweep,
  output logic                  o_sweep_valid,
  output pressure_t [SCT_K-1:0] o_low_p,
  output logic      [SCT_K-1:0] o_low_dest
);

  localparam int unsigned LANES = SCAN_PER_CYCLE;
  localparam int unsigned KEEP = SCT_K;
  localparam int unsigned MERGE_RANK_W = $clog2(2 * KEEP);

  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [MERGE_RANK_W-1:0] merge_rank_t;

  pressure_t                     upd_inc;
  pressure_t                     upd_dec;
  logic                          upd_valid_r;
  set_t                          upd_set_r;
  pressure_t                     upd_p_r;
  pressure_t    [  NUM_SETS-1:0] count_r;
  logic         [SCAN_IDX_W-1:0] scan_idx_r;

  // Read stage
  sweep_entry_t [     LANES-1:0] lane_nxt;
  sweep_entry_t [     LANES-1:0] lane_r;
  logic         [     LANES-1:0] lane_hit_r;
  logic         [SCAN_IDX_W-1:0] scan_idx_nxt;
  logic                          lane_valid_r;
  logic                          lane_first_r;
  logic                          lane_last_r;

  // Batch stage
  sweep_entry_t [     LANES-1:0] lane_now;
  rank_t        [     LANES-1:0] lane_rank;
  sweep_entry_t [      KEEP-1:0] batch_nxt;
  pressure_t                     batch_max_nxt;
  sweep_entry_t [      KEEP-1:0] batch_r;
  pressure_t                     batch_max_r;
  logic                          batch_valid_r;
  logic                          batch_first_r;
  logic                          batch_last_r;

  // Merge stage
  sweep_entry_t [      KEEP-1:0] batch_now;
  sweep_entry_t [      KEEP-1:0] kept_now;
  merge_rank_t  [      KEEP-1:0] kept_rank;
  merge_rank_t  [      KEEP-1:0] batch_rank;
  sweep_entry_t [      KEEP-1:0] merged;
  sweep_entry_t [      KEEP-1:0] kept_r;
  pressure_t                     run_max_r;
  logic                          kept_valid_r;
  logic                          kept_last_r;

  // Capture, multiply and publish stages
  sweep_entry_t [      KEEP-1:0] cap_low_r;
  pressure_t                     cap_min_r;
  pressure_t                     cap_max_r;
  pressure_t                     cap_diff_r;
  logic                          cap_valid_r;
  sweep_entry_t [      KEEP-1:0] mul_low_r;
  pressure_t                     mul_min_r;
  pressure_t                     mul_max_r;
  logic         [  THRESH_W-1:0] mul_product_r;
  logic                          mul_valid_r;
  sc_sweep_t                     sweep_nxt;
  sc_sweep_t                     sweep_r;
  logic                          sweep_valid_r;
  pressure_t    [      KEEP-1:0] low_p_nxt;
  pressure_t    [      KEEP-1:0] low_p_r;

  // Destination flags of the low sets, for the next cycle
  logic         [  THRESH_W-1:0] lpt64_nxt;
  set_t         [      KEEP-1:0] low_set_nxt;
  logic         [      KEEP-1:0] low_hit;
  logic         [      KEEP-1:0] low_keep_dest;
  logic         [      KEEP-1:0] low_inc_dest;
  logic         [      KEEP-1:0] low_dec_dest;
  logic         [      KEEP-1:0] low_hit_r;
  logic         [      KEEP-1:0] low_keep_r;
  logic         [      KEEP-1:0] low_inc_r;
  logic         [      KEEP-1:0] low_dec_r;
  logic                          upd_up_r;

  // Apply the pending update to a swept entry
  function automatic sweep_entry_t track(input sweep_entry_t entry, input logic pend_valid,
                                         input set_t pend_set, input pressure_t pend_p);
    sweep_entry_t result;
    result       = entry;
    result.cur_p = pressure_follow(entry.cur_p, entry.set, pend_valid, pend_set, pend_p);
    return result;
  endfunction

  // Step the updated counter both ways from its current value, and let the late direction
  // pick one at the flop. The update is pending for a cycle: it reaches the counters at the
  // next edge, and every reader takes its value on the way out.
  assign upd_inc = pressure_step(i_upd_base, 1'b1);
  assign upd_dec = pressure_step(i_upd_base, 1'b0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_set_r   <= '0;
      upd_p_r     <= '0;
    end else begin
      upd_valid_r <= i_upd_valid;
      upd_set_r   <= i_upd_set;
      upd_p_r     <= i_upd_up ? upd_inc : upd_dec;
    end
  end

  // Write the pending update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (upd_valid_r) begin
      count_r[upd_set_r] <= upd_p_r;
    end
  end

  // Read the counters. A reader takes the pending update itself, so that a read ends at a
  // flop without a compare behind the multiplexer.
  always_comb begin
    for (int r = 0; r < NUM_RD; r++) begin
      o_rd_p[r] = count_r[i_rd_set[r]];
    end
  end

  // Read eight counters a cycle, set 0 first after reset. Whether the pending update hits a
  // lane is found a cycle ahead, because the sweep's next sets are known.
  assign scan_idx_nxt = scan_idx_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_hit_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        lane_hit_r[l] <= i_upd_valid && (i_upd_set == {scan_idx_nxt, LANE_W'(l)});
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_nxt[l].set    = {scan_idx_r, LANE_W'(l)};
      lane_nxt[l].scan_p = lane_hit_r[l] ? upd_p_r : count_r[lane_nxt[l].set];
      lane_nxt[l].cur_p  = lane_nxt[l].scan_p;
    end
  end

  // Advance the sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_idx_r   <= '0;
      lane_valid_r <= 1'b0;
      lane_first_r <= 1'b0;
      lane_last_r  <= 1'b0;
    end else begin
      scan_idx_r   <= scan_idx_nxt;
      lane_valid_r <= 1'b1;
      lane_first_r <= scan_idx_r == '0;
      lane_last_r  <= scan_idx_r == '1;
    end
  end

  // Register the batch
  always_ff @(posedge i_clk) begin
    lane_r <= lane_nxt;
  end

  // Rank the batch by pressure, lower lane first on a tie
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lane_now[i]  = track(lane_r[i], upd_valid_r, upd_set_r, upd_p_r);
      lane_rank[i] = '0;
      for (int j = 0; j < LANES; j++) begin
        if (j < i) begin
          lane_rank[i] += rank_t'(lane_r[j].scan_p <= lane_r[i].scan_p);
        end else if (j > i) begin
          lane_rank[i] += rank_t'(lane_r[j].scan_p < lane_r[i].scan_p);
        end
      end
    end
  end

  // Keep the four lowest of the batch in order, and the highest
  always_comb begin
    batch_nxt     = '0;
    batch_max_nxt = '0;
    for (int k = 0; k < KEEP; k++) begin
      for (int i = 0; i < LANES; i++) begin
        if (lane_rank[i] == rank_t'(k)) batch_nxt[k] |= lane_now[i];
      end
    end
    for (int i = 0; i < LANES; i++) begin
      if (lane_rank[i] == rank_t'(LANES - 1)) batch_max_nxt |= lane_r[i].scan_p;
    end
  end

  // Pass the batch on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      batch_valid_r <= 1'b0;
      batch_first_r <= 1'b0;
      batch_last_r  <= 1'b0;
    end else begin
      batch_valid_r <= lane_valid_r;
      batch_first_r <= lane_valid_r && lane_first_r;
      batch_last_r  <= lane_valid_r && lane_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    batch_r     <= batch_nxt;
    batch_max_r <= batch_max_nxt;
  end

  // Merge the batch into the kept sets. Every kept set was swept before every batch set, so a
  // kept set wins a tie.
  always_comb begin
    for (int i = 0; i < KEEP; i++) begin
      kept_now[i]   = track(kept_r[i], upd_valid_r, upd_set_r, upd_p_r);
      batch_now[i]  = track(batch_r[i], upd_valid_r, upd_set_r, upd_p_r);
      kept_rank[i]  = merge_rank_t'(i);
      batch_rank[i] = merge_rank_t'(i);
      for (int j = 0; j < KEEP; j++) begin
        kept_rank[i] += merge_rank_t'(batch_r[j].scan_p < kept_r[i].scan_p);
        batch_rank[i] += merge_rank_t'(kept_r[j].scan_p <= batch_r[i].scan_p);
      end
    end
  end

  // Pick the entry of each rank
  always_comb begin
    merged = '0;
    for (int k = 0; k < KEEP; k++) begin
      for (int i = 0; i < KEEP; i++) begin
        if (kept_rank[i] == merge_rank_t'(k)) merged[k] |= kept_now[i];
        if (batch_rank[i] == merge_rank_t'(k)) merged[k] |= batch_now[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_valid_r <= 1'b0;
      kept_last_r  <= 1'b0;
    end else begin
      kept_valid_r <= kept_valid_r || batch_first_r;
      kept_last_r  <= batch_last_r && (kept_valid_r || batch_first_r);
    end
  end

  // Restart the kept sets with the first batch of a sweep
  always_ff @(posedge i_clk) begin
    if (batch_first_r) begin
      kept_r    <= batch_now;
      run_max_r <= batch_max_r;
    end else begin
      kept_r    <= merged;
      run_max_r <= (batch_max_r > run_max_r) ? batch_max_r : run_max_r;
    end
  end

  // Capture the sweep after its last merge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= kept_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (kept_last_r) begin
      cap_low_r  <= kept_now;
      cap_min_r  <= kept_r[0].scan_p;
      cap_max_r  <= run_max_r;
      cap_diff_r <= run_max_r - kept_r[0].scan_p;
    end else begin
      for (int k = 0; k < KEEP; k++) begin
        cap_low_r[k] <= track(cap_low_r[k], upd_valid_r, upd_set_r, upd_p_r);
      end
    end
  end

  // Multiply the spread by alpha. Alpha is sampled here, once a sweep.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= cap_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < KEEP; k++) begin
      mul_low_r[k] <= track(cap_low_r[k], upd_valid_r, upd_set_r, upd_p_r);
    end
    if (cap_valid_r) begin
      mul_min_r     <= cap_min_r;
      mul_max_r     <= cap_max_r;
      mul_product_r <= THRESH_W'(i_alpha) * THRESH_W'(cap_diff_r);
    end
  end

  // Compute the thresholds
  always_comb begin
    sweep_nxt.min   = mul_min_r;
    sweep_nxt.max   = mul_max_r;
    sweep_nxt.hpt64 = {mul_max_r, ALPHA_W'(0)} - mul_product_r;
    sweep_nxt.lpt64 = {mul_min_r, ALPHA_W'(0)} + mul_product_r;
    for (int k = 0; k < KEEP; k++) begin
      sweep_nxt.low_set[k] = mul_low_r[k].set;
    end
  end

  // Publish the sweep, and follow the lowest sets' pressure afterwards
  always_comb begin
    for (int k = 0; k < KEEP; k++) begin
      if (mul_valid_r) begin
        low_p_nxt[k] =
            pressure_follow(mul_low_r[k].cur_p, mul_low_r[k].set, upd_valid_r, upd_set_r, upd_p_r);
      end else begin
        low_p_nxt[k] =
            pressure_follow(low_p_r[k], sweep_r.low_set[k], upd_valid_r, upd_set_r, upd_p_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= '0;
      sweep_valid_r <= 1'b0;
      low_p_r       <= '0;
    end else begin
      if (mul_valid_r) begin
        sweep_r       <= sweep_nxt;
        sweep_valid_r <= 1'b1;
      end
      low_p_r <= low_p_nxt;
    end
  end

  assign o_sweep       = sweep_r;
  assign o_sweep_valid = sweep_valid_r;

  // Take the pending update into the low-set pressures
  always_comb begin
    for (int k = 0; k < KEEP; k++) begin
      o_low_p[k] = pressure_follow(low_p_r[k], sweep_r.low_set[k], upd_valid_r, upd_set_r, upd_p_r);
    end
  end

  // Flag the low sets that are destinations in the next cycle, under the thresholds shown
  // then. A low set hit by this cycle's update keeps the flags of both of its stepped values,
  // and the registered update picks one behind the flops. The update's valid and direction
  // come too late in the cycle for logic in front of a flop, and the decision at P3 has time
  // for the one multiplexer.
  always_comb begin
    lpt64_nxt = mul_valid_r ? sweep_nxt.lpt64 : sweep_r.lpt64;
    for (int k = 0; k < KEEP; k++) begin
      low_set_nxt[k]   = mul_valid_r ? mul_low_r[k].set : sweep_r.low_set[k];
      low_hit[k]       = i_upd_set == low_set_nxt[k];
      low_keep_dest[k] = p64_below(low_p_nxt[k], lpt64_nxt);
      low_inc_dest[k]  = p64_below(pressure_step(low_p_nxt[k], 1'b1), lpt64_nxt);
      low_dec_dest[k]  = p64_below(pressure_step(low_p_nxt[k], 1'b0), lpt64_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_hit_r  <= '0;
      low_keep_r <= '0;
      low_inc_r  <= '0;
      low_dec_r  <= '0;
      upd_up_r   <= 1'b0;
    end else begin
      low_hit_r  <= low_hit;
      low_keep_r <= low_keep_dest;
      low_inc_r  <= low_inc_dest;
      low_dec_r  <= low_dec_dest;
      upd_up_r   <= i_upd_up;
    end
  end

  always_comb begin
    for (int k = 0; k < KEEP; k++) begin
      if (upd_valid_r && low_hit_r[k]) begin
        o_low_dest[k] = upd_up_r ? low_inc_r[k] : low_dec_r[k];
      end else begin
        o_low_dest[k] = low_keep_r[k];
      end
    end
  end

`ifndef SYNTHESIS
  // Check that a tracked entry holds its set's current counter. The checks take every value
  // as an argument, so that the assertions sample them before the clock edge.
  function automatic logic tracked(input sweep_entry_t [KEEP-1:0] entries,
                                   input pressure_t [NUM_SETS-1:0] counts);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < KEEP; k++) begin
      ok &= entries[k].cur_p == counts[entries[k].set];
    end
    return ok;
  endfunction

  // Check that kept entries are ordered by pressure, then set
  function automatic logic ordered(input sweep_entry_t [KEEP-1:0] entries);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k + 1 < KEEP; k++) begin
      ok &= (entries[k].scan_p < entries[k+1].scan_p) ||
          ((entries[k].scan_p == entries[k+1].scan_p) && (entries[k].set < entries[k+1].set));
    end
    return ok;
  endfunction

  function automatic logic low_p_current(input pressure_t [KEEP-1:0] low_p,
                                         input set_t [KEEP-1:0] low_set,
                                         input pressure_t [NUM_SETS-1:0] counts);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < KEEP; k++) begin
      ok &= low_p[k] == counts[low_set[k]];
    end
    return ok;
  endfunction

  function automatic logic ranks_unique(input merge_rank_t [KEEP-1:0] kept_ranks,
                                        input merge_rank_t [KEEP-1:0] batch_ranks);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < KEEP; k++) begin
      logic [2*KEEP-1:0] hits;
      for (int i = 0; i < KEEP; i++) begin
        hits[i]      = kept_ranks[i] == merge_rank_t'(k);
        hits[KEEP+i] = batch_ranks[i] == merge_rank_t'(k);
      end
      ok &= $onehot(hits);
    end
    return ok;
  endfunction

  a_kept_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_valid_r |-> ordered(kept_r));

  a_batch_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) batch_valid_r |-> ordered(batch_r));

  a_merge_ranks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kept_valid_r && batch_valid_r && !batch_first_r |-> ranks_unique(
      kept_rank, batch_rank
  ));

  a_kept_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_valid_r |-> tracked(
      kept_r, count_r
  ));

  a_capture_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_valid_r || mul_valid_r || sweep_valid_r |->
      tracked(
      cap_low_r, count_r
  ));

  a_low_p_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_valid_r |-> low_p_current(
      low_p_r, sweep_r.low_set, count_r
  ));

  // The update's base is its counter's value before it
  a_upd_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> i_upd_base ==
      pressure_follow(
      count_r[i_upd_set], i_upd_set, upd_valid_r, upd_set_r, upd_p_r
  ));

  // The pending update holds the new value of its counter
  a_pend_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_valid_r |=> $past(
      upd_p_r
  ) == count_r[$past(
      upd_set_r
  )]);

  // The destination flags agree with the low-set pressures
  function automatic logic low_dest_current(input logic [KEEP-1:0] low_dest,
                                            input pressure_t [KEEP-1:0] low_p,
                                            input logic [THRESH_W-1:0] lpt64);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < KEEP; k++) begin
      ok &= low_dest[k] == p64_below(low_p[k], lpt64);
    end
    return ok;
  endfunction

  a_low_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_valid_r |-> low_dest_current(
      o_low_dest, o_low_p, sweep_r.lpt64
  ));

  a_min_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_valid_r |->
      sweep_r.min <= sweep_r.max);
`endif

endmodule
