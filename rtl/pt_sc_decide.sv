// Retention decision

module pt_sc_decide
  import pt_pkg::*;
  import pt_sc_pkg::*;
(
  input  logic                     i_enable,
  input  logic         [      2:0] i_limit,
  input  set_t                     i_src_set,
  input  pressure_t                i_src_p,
  input  logic                     i_victim_valid,
  input  logic                     i_victim_retained,
  input  sct_row_t                 i_row,
  input  pressure_t    [SCT_K-1:0] i_dest_p,
  input  sc_sweep_t                i_sweep,
  input  logic                     i_sweep_valid,
  input  logic         [SCT_K-1:0] i_low_dest,
  input  logic                     i_retq_room,
  output sc_decision_t             o_decision
);

  logic                  eligible;
  logic [     SCT_K-1:0] open_slot;
  logic [     SCT_K-1:0] ptr_cand;
  logic [     SCT_K-1:0] ptr_dest;
  logic [     SCT_K-1:0] ptr_best;
  logic                  use_ptr;
  logic [SCT_SLOT_W-1:0] best_slot;
  set_t                  best_dest;
  logic [     SCT_K-1:0] low_first;
  set_t                  low_dest;
  logic [     SCT_K-1:0] free_slot;
  logic [SCT_SLOT_W-1:0] new_slot;
  logic                  any_free;
  logic [     SCT_K-1:0] low_ok;
  logic                  any_low;
  logic                  new_ok;

  // Check the victim and the source set
  assign eligible = i_enable && i_victim_valid && !i_victim_retained && i_sweep_valid && p64_above(
      i_src_p, i_sweep.hpt64
  );

  // Mark usable pointers. A pointer whose count is at its maximum takes no further line, so it
  // is left out of the choice as if its slot were above the limit.
  assign open_slot = sct_open_slots(i_limit);

  always_comb begin
    for (int k = 0; k < SCT_K; k++) begin
      ptr_cand[k] = open_slot[k] && i_row[k].valid &&
          (i_row[k].count < sct_count_t'(SCT_COUNT_MAX));
      ptr_dest[k] = ptr_cand[k] && p64_below(i_dest_p[k], i_sweep.lpt64);
    end
  end

  // Pick the lowest destination pressure, lower slot on a tie. The lowest candidate is a
  // destination exactly when any candidate is one, so the use test skips the pick.
  always_comb begin
    for (int k = 0; k < SCT_K; k++) begin
      ptr_best[k] = ptr_cand[k];
      for (int j = 0; j < SCT_K; j++) begin
        if (j < k) begin
          ptr_best[k] &= !ptr_cand[j] || (i_dest_p[k] < i_dest_p[j]);
        end else if (j > k) begin
          ptr_best[k] &= !ptr_cand[j] || (i_dest_p[k] <= i_dest_p[j]);
        end
      end
    end
  end

  assign use_ptr = |ptr_dest;

  // Encode the pick, and take its destination from the one-hot pick
  always_comb begin
    best_slot = '0;
    best_dest = '0;
    for (int k = 0; k < SCT_K; k++) begin
      if (ptr_best[k]) begin
        best_slot |= SCT_SLOT_W'(k);
        best_dest |= i_row[k].dest;
      end
    end
  end

  // Find the lowest free slot below the limit
  always_comb begin
    for (int k = 0; k < SCT_K; k++) begin
      free_slot[k] = open_slot[k] && !i_row[k].valid;
    end
  end

  pt_find_first #(
    .N    (SCT_K),
    .IDX_W(SCT_SLOT_W)
  ) u_free_slot (
    .i_bits (free_slot),
    .o_index(new_slot),
    .o_any  (any_free)
  );

  // Qualify the registered lowest sets as new destinations
  always_comb begin
    for (int m = 0; m < SCT_K; m++) begin
      low_ok[m] = (i_sweep.low_set[m] != i_src_set) && !sct_has_dest(i_row, i_sweep.low_set[m]) &&
          i_low_dest[m];
    end
  end

  assign any_low = |low_ok;

  always_comb begin
    low_dest = '0;
    for (int m = 0; m < SCT_K; m++) begin
      low_first[m] = low_ok[m];
      for (int j = 0; j < m; j++) low_first[m] &= !low_ok[j];
      if (low_first[m]) low_dest |= i_sweep.low_set[m];
    end
  end

  assign new_ok             = any_free && any_low;

  // Decide
  assign o_decision.retain  = eligible && (use_ptr || new_ok) && i_retq_room;
  assign o_decision.new_ptr = !use_ptr;
  assign o_decision.slot    = use_ptr ? best_slot : new_slot;
  assign o_decision.dest    = use_ptr ? best_dest : low_dest;

`ifndef SYNTHESIS
  a_best_onehot :
  assert final (ptr_cand == '0 || $onehot(ptr_best));

  a_retain_open :
  assert final (!o_decision.retain || open_slot[o_decision.slot]);

  a_retain_count :
  assert final (!o_decision.retain || o_decision.new_ptr ||
      (i_row[o_decision.slot].valid &&
       (i_row[o_decision.slot].count < sct_count_t'(SCT_COUNT_MAX))));

  a_new_pointer_free :
  assert final (!o_decision.retain || !o_decision.new_ptr ||
      (!i_row[o_decision.slot].valid && (o_decision.dest != i_src_set) &&
       !sct_has_dest(
      i_row, o_decision.dest
  )));
`endif

endmodule
