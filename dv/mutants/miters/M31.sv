// Pressure counter miter for mutant M31

// The original and the mutated module run side by side on the same inputs. Besides equal
// outputs the miter asserts the invariant that makes the proof inductive: every register
// is equal in both copies, except that the mutant's pending update may be valid where the
// original's is not, which happens only in the first cycle after reset, when it writes the
// zero that set 0 already holds and no sweep is in flight; and a swept entry's current
// pressure, which the pending update reaches, may differ only while its stage is empty.
module M31_miter
  import pt_pkg::*;
  import pt_sc_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic      [ALPHA_W-1:0] i_alpha,
  input logic                    i_upd_valid,
  input set_t                    i_upd_set,
  input pressure_t               i_upd_base,
  input logic                    i_upd_up,
  input set_t      [    SCT_K:0] i_rd_set
);

  localparam int unsigned KEEP = SCT_K;
  localparam int unsigned LANES = SCAN_PER_CYCLE;

  pressure_t [  SCT_K:0] gold_rd_p;
  pressure_t [  SCT_K:0] gate_rd_p;
  sc_sweep_t             gold_sweep;
  sc_sweep_t             gate_sweep;
  logic                  gold_sweep_valid;
  logic                  gate_sweep_valid;
  pressure_t [SCT_K-1:0] gold_low_p;
  pressure_t [SCT_K-1:0] gate_low_p;
  logic      [SCT_K-1:0] gold_low_dest;
  logic      [SCT_K-1:0] gate_low_dest;
  logic                  started_r = 1'b0;
  logic                  pend_apart;
  logic                  stages_empty;

  pt_sc_pressure u_gold (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alpha      (i_alpha),
    .i_upd_valid  (i_upd_valid),
    .i_upd_set    (i_upd_set),
    .i_upd_base   (i_upd_base),
    .i_upd_up     (i_upd_up),
    .i_rd_set     (i_rd_set),
    .o_rd_p       (gold_rd_p),
    .o_sweep      (gold_sweep),
    .o_sweep_valid(gold_sweep_valid),
    .o_low_p      (gold_low_p),
    .o_low_dest   (gold_low_dest)
  );

  pt_sc_pressure_mutant u_gate (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alpha      (i_alpha),
    .i_upd_valid  (i_upd_valid),
    .i_upd_set    (i_upd_set),
    .i_upd_base   (i_upd_base),
    .i_upd_up     (i_upd_up),
    .i_rd_set     (i_rd_set),
    .o_rd_p       (gate_rd_p),
    .o_sweep      (gate_sweep),
    .o_sweep_valid(gate_sweep_valid),
    .o_low_p      (gate_low_p),
    .o_low_dest   (gate_low_dest)
  );

  // Start in reset from one state, the same in both copies
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (u_gold.lane_r == u_gate.lane_r);
      assume (u_gold.batch_r == u_gate.batch_r);
      assume (u_gold.batch_max_r == u_gate.batch_max_r);
      assume (u_gold.kept_r == u_gate.kept_r);
      assume (u_gold.run_max_r == u_gate.run_max_r);
      assume (u_gold.cap_low_r == u_gate.cap_low_r);
      assume (u_gold.cap_min_r == u_gate.cap_min_r);
      assume (u_gold.cap_max_r == u_gate.cap_max_r);
      assume (u_gold.cap_diff_r == u_gate.cap_diff_r);
      assume (u_gold.mul_low_r == u_gate.mul_low_r);
      assume (u_gold.mul_min_r == u_gate.mul_min_r);
      assume (u_gold.mul_max_r == u_gate.mul_max_r);
      assume (u_gold.mul_product_r == u_gate.mul_product_r);
      assume (u_gold.upd_valid_r == u_gate.upd_valid_r);
      assume (u_gold.upd_set_r == u_gate.upd_set_r);
      assume (u_gold.upd_p_r == u_gate.upd_p_r);
      assume (u_gold.count_r == u_gate.count_r);
      assume (u_gold.scan_idx_r == u_gate.scan_idx_r);
      assume (u_gold.lane_hit_r == u_gate.lane_hit_r);
      assume (u_gold.lane_valid_r == u_gate.lane_valid_r);
      assume (u_gold.lane_first_r == u_gate.lane_first_r);
      assume (u_gold.lane_last_r == u_gate.lane_last_r);
      assume (u_gold.batch_valid_r == u_gate.batch_valid_r);
      assume (u_gold.batch_first_r == u_gate.batch_first_r);
      assume (u_gold.batch_last_r == u_gate.batch_last_r);
      assume (u_gold.kept_valid_r == u_gate.kept_valid_r);
      assume (u_gold.kept_last_r == u_gate.kept_last_r);
      assume (u_gold.cap_valid_r == u_gate.cap_valid_r);
      assume (u_gold.mul_valid_r == u_gate.mul_valid_r);
      assume (u_gold.sweep_r == u_gate.sweep_r);
      assume (u_gold.sweep_valid_r == u_gate.sweep_valid_r);
      assume (u_gold.low_p_r == u_gate.low_p_r);
      assume (u_gold.low_hit_r == u_gate.low_hit_r);
      assume (u_gold.low_keep_r == u_gate.low_keep_r);
      assume (u_gold.low_inc_r == u_gate.low_inc_r);
      assume (u_gold.low_dec_r == u_gate.low_dec_r);
      assume (u_gold.upd_up_r == u_gate.upd_up_r);
    end
  end

  // Compare the sets and ranking pressures of swept entries, and their current pressures
  // where the stage holds valid entries
  function automatic logic ranked_equal(input sweep_entry_t [KEEP-1:0] gold,
                                        input sweep_entry_t [KEEP-1:0] gate, input logic valid);
    logic equal;
    equal = 1'b1;
    for (int k = 0; k < KEEP; k++) begin
      equal &= gold[k].set == gate[k].set && gold[k].scan_p == gate[k].scan_p;
      equal &= !valid || gold[k].cur_p == gate[k].cur_p;
    end
    return equal;
  endfunction

  assign pend_apart = u_gold.upd_valid_r != u_gate.upd_valid_r;
  assign stages_empty = !u_gold.lane_valid_r && !u_gold.batch_valid_r && !u_gold.batch_first_r &&
      !u_gold.batch_last_r && !u_gold.kept_valid_r && !u_gold.kept_last_r &&
      !u_gold.cap_valid_r && !u_gold.mul_valid_r && !u_gold.sweep_valid_r &&
      u_gold.sweep_r == '0 && u_gold.low_p_r == '0 && u_gold.low_hit_r == '0 &&
      u_gold.low_keep_r == '0 && u_gold.low_inc_r == '0 && u_gold.low_dec_r == '0 &&
      !u_gold.upd_up_r;

  // Outputs
  a_rd_p :
  assert property (@(posedge i_clk) !started_r || gold_rd_p == gate_rd_p);
  a_sweep :
  assert property (@(posedge i_clk) !started_r ||
      (gold_sweep == gate_sweep && gold_sweep_valid == gate_sweep_valid));
  a_low :
  assert property (@(posedge i_clk) !started_r ||
      (gold_low_p == gate_low_p && gold_low_dest == gate_low_dest));

  // Invariant
  a_pend :
  assert property (@(posedge i_clk) !started_r || !pend_apart ||
      (u_gate.upd_valid_r && u_gold.upd_set_r == '0 && u_gold.upd_p_r == '0 &&
       u_gold.count_r[0] == '0 && stages_empty));
  a_state :
  assert property (@(posedge i_clk) !started_r ||
      (u_gold.upd_set_r == u_gate.upd_set_r && u_gold.upd_p_r == u_gate.upd_p_r &&
       u_gold.count_r == u_gate.count_r && u_gold.scan_idx_r == u_gate.scan_idx_r &&
       u_gold.lane_hit_r == u_gate.lane_hit_r && u_gold.lane_r == u_gate.lane_r &&
       u_gold.lane_valid_r == u_gate.lane_valid_r && u_gold.lane_first_r == u_gate.lane_first_r &&
       u_gold.lane_last_r == u_gate.lane_last_r &&
       u_gold.batch_valid_r == u_gate.batch_valid_r &&
       u_gold.batch_first_r == u_gate.batch_first_r &&
       u_gold.batch_last_r == u_gate.batch_last_r && u_gold.batch_max_r == u_gate.batch_max_r &&
       u_gold.kept_valid_r == u_gate.kept_valid_r && u_gold.kept_last_r == u_gate.kept_last_r &&
       u_gold.run_max_r == u_gate.run_max_r && u_gold.cap_valid_r == u_gate.cap_valid_r &&
       u_gold.cap_min_r == u_gate.cap_min_r && u_gold.cap_max_r == u_gate.cap_max_r &&
       u_gold.cap_diff_r == u_gate.cap_diff_r && u_gold.mul_valid_r == u_gate.mul_valid_r &&
       u_gold.mul_min_r == u_gate.mul_min_r && u_gold.mul_max_r == u_gate.mul_max_r &&
       u_gold.mul_product_r == u_gate.mul_product_r && u_gold.sweep_r == u_gate.sweep_r &&
       u_gold.sweep_valid_r == u_gate.sweep_valid_r && u_gold.low_p_r == u_gate.low_p_r &&
       u_gold.low_hit_r == u_gate.low_hit_r && u_gold.low_keep_r == u_gate.low_keep_r &&
       u_gold.low_inc_r == u_gate.low_inc_r && u_gold.low_dec_r == u_gate.low_dec_r &&
       u_gold.upd_up_r == u_gate.upd_up_r));
  a_swept :
  assert property (@(posedge i_clk) !started_r || (ranked_equal(
      u_gold.batch_r, u_gate.batch_r, u_gold.batch_valid_r
  ) && ranked_equal(
      u_gold.kept_r, u_gate.kept_r, u_gold.kept_valid_r
  ) && ranked_equal(
      u_gold.cap_low_r,
      u_gate.cap_low_r,
      u_gold.cap_valid_r || u_gold.mul_valid_r || u_gold.sweep_valid_r
  ) && ranked_equal(
      u_gold.mul_low_r, u_gate.mul_low_r, u_gold.mul_valid_r || u_gold.sweep_valid_r
  )));
  a_kept_batch :
  assert property (@(posedge i_clk) !started_r || !u_gold.kept_valid_r || u_gold.batch_valid_r);
  a_batch_lane :
  assert property (@(posedge i_clk) !started_r || !u_gold.batch_valid_r || u_gold.lane_valid_r);
  a_batch_ends :
  assert property (@(posedge i_clk) !started_r ||
      ((!u_gold.batch_first_r && !u_gold.batch_last_r) || u_gold.batch_valid_r));
  a_kept_last :
  assert property (@(posedge i_clk) !started_r || !u_gold.kept_last_r || u_gold.kept_valid_r);

endmodule
