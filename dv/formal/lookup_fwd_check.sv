// Lookup view forwarding proof harness

// The harness joins the lookup, with its state array and SCT, to the decision stage as the
// slice does, and drives every other input freely. It watches one set of the state array and
// the same row of the SCT, and keeps a shadow of each: the last word written there, or the
// RAM's own word before any write.
module lookup_fwd_check
  import pt_pkg::*;
  import pt_slice_pkg::*;
  import pt_sc_pkg::*;
#(
  parameter bit CHECK_DEST = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n,

  // Passes into P1, and every input of the two units that the proof leaves free
  input logic                            i_valid,
  input pass_t                           i_pass,
  input cfg_t                            i_cfg,
  input logic         [    NUM_MSHR-1:0] i_mshr_valid,
  input line_addr_t   [    NUM_MSHR-1:0] i_mshr_addr,
  input logic         [    NUM_MSHR-1:0] i_resv_valid,
  input set_t         [    NUM_MSHR-1:0] i_resv_set,
  input way_t         [    NUM_MSHR-1:0] i_resv_way,
  input logic         [    NUM_MSHR-1:0] i_mshr_victim_valid,
  input line_addr_t   [    NUM_MSHR-1:0] i_mshr_victim_addr,
  input logic         [  RETQ_DEPTH-1:0] i_retq_valid,
  input line_addr_t   [  RETQ_DEPTH-1:0] i_retq_addr,
  input logic         [  RETQ_DEPTH-1:0] i_retq_resv_valid,
  input set_t         [  RETQ_DEPTH-1:0] i_retq_resv_set,
  input way_t         [  RETQ_DEPTH-1:0] i_retq_resv_way,
  input logic         [  RETQ_DEPTH-1:0] i_retq_victim_valid,
  input line_addr_t   [  RETQ_DEPTH-1:0] i_retq_victim_addr,
  input logic         [  WALK_HOLDS-1:0] i_hold_valid,
  input set_t         [  WALK_HOLDS-1:0] i_hold_set,
  input way_t         [  WALK_HOLDS-1:0] i_hold_way,
  input logic         [  WALK_HOLDS-1:0] i_hold_addr_valid,
  input line_addr_t   [  WALK_HOLDS-1:0] i_hold_addr,
  input logic         [     NUM_WBB-1:0] i_wbb_valid,
  input line_addr_t   [     NUM_WBB-1:0] i_wbb_addr,
  input logic         [READOUT_DEPTH-1:0] i_readout_valid,
  input line_addr_t   [READOUT_DEPTH-1:0] i_readout_addr,
  input logic         [REPLAY_DEPTH-1:0] i_replay_valid,
  input line_addr_t   [REPLAY_DEPTH-1:0] i_replay_addr,
  input pressure_t    [         SCT_K:0] i_prs,
  input logic                            i_inj_arm,
  input logic         [ SLICE_TAG_W-1:0] i_inj_flip,
  input logic         [    NUM_MSHR-1:0] i_rd_mergeable,
  input logic         [    NUM_MSHR-1:0] i_wr_mergeable,
  input logic                            i_alloc_ready,
  input mshr_idx_t                       i_alloc_idx,
  input logic                            i_wbb_credit,
  input sc_decision_t                    i_decision,
  input logic                            i_retq_room,
  input logic         [      RETQ_W-1:0] i_retq_push_idx,
  input logic                            i_probe_room,
  input logic         [ PROBE_DEPTH-1:0] i_probe_hit
);

  localparam int unsigned SEGMENT_W = 2;
  localparam int unsigned SEGMENTS = 4;

  logic                         started_r = 1'b0;

  // Lookup and decision stage
  logic                         p3_valid;
  stage3_t                      p3;
  logic                         p3_victim_valid;
  line_addr_t                   p3_victim_addr;
  victim_info_t                 p3_victim_info;
  tag_t                         p3_entry_tag;
  logic                         state_write;
  slice_state_t                 state_wdata;
  logic                         sct_write;
  set_t                         sct_wset;
  sct_row_t                     sct_wrow;
  logic                         upd_valid;
  set_t                         upd_set;
  logic                         upd_up;
  pressure_t                    upd_base;
  set_t         [      SCT_K:0] prs_set;

  // Views of the passes in P2 and P3
  logic                         p2_valid;
  pass_t                        p2_pass;
  slice_state_t                 p2_state_view;
  sct_row_t                     p2_sct_view;

  // Shadows of the watched set and row
  set_t                         chosen;
  logic         [SEGMENT_W-1:0] chosen_segment;
  slice_state_t                 state_word;
  slice_state_t [ SEGMENTS-1:0] segment_word;
  logic                         state_now;
  logic                         sct_now;
  slice_state_t                 state_shadow_r;
  sct_row_t                     sct_shadow_r;
  slice_state_t                 state_expect;
  sct_row_t                     sct_expect;
  logic                         written_r;
  way_mask_t    [NUM_PARTS-1:0] alloc_mask;

  // The slice forms the allocation masks from the configuration in a register stage; the
  // lookup here takes them from the same configuration it sees
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) alloc_mask[p] = alloc_ways(i_cfg.part_mask[p], i_cfg.lock_mask);
  end

  pt_slice_lookup u_lookup (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (i_cfg),
    .i_alloc_ways       (alloc_mask),
    .i_valid            (i_valid),
    .i_pass             (i_pass),
    .i_mshr_valid       (i_mshr_valid),
    .i_mshr_addr        (i_mshr_addr),
    .i_resv_valid       (i_resv_valid),
    .i_resv_set         (i_resv_set),
    .i_resv_way         (i_resv_way),
    .i_victim_valid     (i_mshr_victim_valid),
    .i_victim_addr      (i_mshr_victim_addr),
    .i_retq_valid       (i_retq_valid),
    .i_retq_addr        (i_retq_addr),
    .i_retq_resv_valid  (i_retq_resv_valid),
    .i_retq_resv_set    (i_retq_resv_set),
    .i_retq_resv_way    (i_retq_resv_way),
    .i_retq_victim_valid(i_retq_victim_valid),
    .i_retq_victim_addr (i_retq_victim_addr),
    .i_hold_valid       (i_hold_valid),
    .i_hold_set         (i_hold_set),
    .i_hold_way         (i_hold_way),
    .i_hold_addr_valid  (i_hold_addr_valid),
    .i_hold_addr        (i_hold_addr),
    .i_wbb_valid        (i_wbb_valid),
    .i_wbb_addr         (i_wbb_addr),
    .i_readout_valid    (i_readout_valid),
    .i_readout_addr     (i_readout_addr),
    .i_replay_valid     (i_replay_valid),
    .i_replay_addr      (i_replay_addr),
    .i_state_write      (state_write),
    .i_state_wdata      (state_wdata),
    .i_sct_write        (sct_write),
    .i_sct_wset         (sct_wset),
    .i_sct_wrow         (sct_wrow),
    .o_prs_set          (prs_set),
    .i_prs              (i_prs),
    .i_upd_valid        (upd_valid),
    .i_upd_set          (upd_set),
    .i_upd_up           (upd_up),
    .o_upd_base         (upd_base),
    .i_inj_arm          (i_inj_arm),
    .i_inj_flip         (i_inj_flip),
    .o_inj_done         (),
    .o_p1_valid         (),
    .o_p1_set           (),
    .o_p2_valid         (),
    .o_p2_set           (),
    .o_new_in_flight    (),
    .o_busy             (),
    .o_inval_valid      (),
    .o_inval_set        (),
    .o_inval_way        (),
    .o_inval_meta       (),
    .o_err_valid        (),
    .o_err              (),
    .o_p3_valid         (p3_valid),
    .o_p3               (p3),
    .o_p3_victim_valid  (p3_victim_valid),
    .o_p3_victim_addr   (p3_victim_addr),
    .o_p3_victim_info   (p3_victim_info),
    .o_p3_entry_tag     (p3_entry_tag)
  );

  pt_slice_ctrl u_ctrl (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (i_cfg),
    .i_valid           (p3_valid),
    .i_p3              (p3),
    .i_victim_valid    (p3_victim_valid),
    .i_victim_addr     (p3_victim_addr),
    .i_victim_info     (p3_victim_info),
    .i_entry_tag       (p3_entry_tag),
    .i_mshr_valid      (i_mshr_valid),
    .i_mshr_addr       (i_mshr_addr),
    .i_rd_mergeable    (i_rd_mergeable),
    .i_wr_mergeable    (i_wr_mergeable),
    .i_alloc_ready     (i_alloc_ready),
    .i_alloc_idx       (i_alloc_idx),
    .i_wbb_credit      (i_wbb_credit),
    .i_decision        (i_decision),
    .i_retq_room       (i_retq_room),
    .i_retq_push_idx   (i_retq_push_idx),
    .o_retq_push       (),
    .o_retq_push_data  (),
    .i_probe_room      (i_probe_room),
    .i_probe_hit       (i_probe_hit),
    .o_probe_push      (),
    .o_probe_done      (),
    .o_probe_served    (),
    .o_cmd_valid       (),
    .o_cmd             (),
    .o_mres_valid      (),
    .o_rres_valid      (),
    .o_mres            (),
    .o_dop_valid       (),
    .o_dop             (),
    .o_victim_read     (),
    .o_victim_read_held(),
    .o_victim_hold_drop(),
    .o_victim_addr     (),
    .o_state_write     (state_write),
    .o_state_wdata     (state_wdata),
    .o_sct_write       (sct_write),
    .o_sct_wset        (sct_wset),
    .o_sct_wrow        (sct_wrow),
    .o_upd_valid       (upd_valid),
    .o_upd_set         (upd_set),
    .o_upd_up          (upd_up),
    .o_wack_valid      (),
    .o_wack            (),
    .o_wack_release    (),
    .o_return_release  (),
    .o_replay_push     (),
    .o_replay_req      (),
    .o_replay_requeue  (),
    .o_replay_done     (),
    .o_replay_idx      (),
    .o_wres_valid      (),
    .o_wres            (),
    .o_evt             (),
    .o_empty           ()
  );

  // Take the P2 pass and the view it hands to P3
  assign p2_valid       = u_lookup.p2_valid_r;
  assign p2_pass        = u_lookup.p2_pass_r;
  assign p2_state_view  = u_lookup.p2_state_fwd ? state_wdata : u_lookup.p2_state;
  assign p2_sct_view    = u_lookup.p2_sct_fwd ? sct_wrow : u_lookup.p2_sct;

  // Watch one set in every RAM, the same in all
  assign chosen         = u_lookup.u_sct.u_ram.watch_addr;
  assign chosen_segment = chosen[SET_W-1-:SEGMENT_W];

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_watch
    always_comb begin
      assume (u_lookup.u_state_array.g_segment[g].u_ram.watch_addr == chosen[SET_W-3:0]);
    end
  end

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_word
    assign segment_word[g] = u_lookup.u_state_array.g_segment[g].u_ram.watch_word;
  end

  assign state_word = segment_word[chosen_segment];

  // Start in reset, with the shadows holding the RAM words
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (state_shadow_r == state_word);
      assume (sct_shadow_r == u_lookup.u_sct.u_ram.watch_word);
    end
  end

  // Follow every write to the watched set and row, in reset too
  assign state_now = p3_valid && p3.pass.set == chosen;
  assign sct_now   = p3_valid && sct_wset == chosen;

  always_ff @(posedge i_clk) begin
    if (state_now) state_shadow_r <= state_wdata;
    if (sct_now) sct_shadow_r <= sct_wrow;
  end

  // Expect in P2 every older write, the one made in this cycle included
  assign state_expect = state_now ? state_wdata : state_shadow_r;
  assign sct_expect   = sct_now ? sct_wrow : sct_shadow_r;

  // A pass in P2 hands to P3 the last write to its set and row
  a_state_p2_latest :
  assert property (@(posedge i_clk)
      !i_rst_n || !p2_valid || p2_pass.set != chosen || p2_state_view == state_expect);
  a_sct_p2_latest :
  assert property (@(posedge i_clk)
      !i_rst_n || !p2_valid || p2_pass.sct_set != chosen || p2_sct_view == sct_expect);

  // A pass in P3 decides on the last write before its own
  a_state_latest :
  assert property (@(posedge i_clk)
      !i_rst_n || !p3_valid || p3.pass.set != chosen || p3.state == state_shadow_r);
  a_sct_latest :
  assert property (@(posedge i_clk)
      !i_rst_n || !p3_valid || p3.pass.sct_set != chosen || p3.sct == sct_shadow_r);

  // A pass that writes nothing leaves the word as it was
  a_state_kept :
  assert property (@(posedge i_clk)
      !i_rst_n || !state_now || state_write || state_wdata == state_shadow_r);
  a_sct_kept :
  assert property (@(posedge i_clk) !i_rst_n || !sct_now || sct_write || sct_wrow == sct_shadow_r);

  // A pass in P2 that forwards from a pass in P3 writing nothing already holds its view
  a_state_view :
  assert property (@(posedge i_clk)
      !i_rst_n || !p2_valid || p2_pass.set != chosen || !u_lookup.p2_state_fwd || state_write ||
      u_lookup.p2_state == p3.state);
  a_sct_view :
  assert property (@(posedge i_clk)
      !i_rst_n || !p2_valid || p2_pass.sct_set != chosen || !u_lookup.p2_sct_fwd || sct_write ||
      u_lookup.p2_sct == p3.sct);

  // The watched words hold the shadows, which makes the proof inductive
  a_state_word :
  assert property (@(posedge i_clk) state_word == state_shadow_r);
  a_sct_word :
  assert property (@(posedge i_clk) u_lookup.u_sct.u_ram.watch_word == sct_shadow_r);

  // Check the destinations that a select reads for its pressures, under the arbiter's rules:
  // a select waits while a pass of its set is in P1 or P2, and an MSHR select and the
  // initialization walk work on their own row
  if (CHECK_DEST) begin : g_dest
    logic dest_same;

    always_comb begin
      if (i_valid && i_pass.kind == PASS_SELECT) begin
        assume (!(u_lookup.p1_valid_r && u_lookup.p1_pass_r.set == i_pass.set));
        assume (!(p2_valid && p2_pass.set == i_pass.set));
      end
      if (i_valid && (i_pass.kind == PASS_SELECT && !i_pass.retq || i_pass.kind == PASS_INIT)) begin
        assume (i_pass.sct_set == i_pass.set);
      end
    end

    always_comb begin
      dest_same = 1'b1;
      for (int k = 0; k < SCT_K; k++) begin
        if (prs_set[k+1] != p2_sct_view[k].dest) dest_same = 1'b0;
      end
    end

    // Keep the arbiter's rules in the stages, which makes the proof inductive
    for (genvar stage = 1; stage <= 3; stage++) begin : g_stage
      logic  valid;
      pass_t pass;

      assign valid = (stage == 1) ? u_lookup.p1_valid_r : (stage == 2) ? p2_valid : p3_valid;
      assign pass  = (stage == 1) ? u_lookup.p1_pass_r : (stage == 2) ? p2_pass : p3.pass;

      a_own_row :
      assert property (@(posedge i_clk)
          !i_rst_n || !valid || !((pass.kind == PASS_SELECT && !pass.retq) ||
          pass.kind == PASS_INIT) || pass.sct_set == pass.set);
    end

    a_select_p1 :
    assert property (@(posedge i_clk)
        !i_rst_n || !u_lookup.p1_valid_r || u_lookup.p1_pass_r.kind != PASS_SELECT ||
        !((p2_valid && p2_pass.set == u_lookup.p1_pass_r.set) ||
          (p3_valid && p3.pass.set == u_lookup.p1_pass_r.set)));
    a_select_p2 :
    assert property (@(posedge i_clk)
        !i_rst_n || !p2_valid || p2_pass.kind != PASS_SELECT ||
        !(p3_valid && p3.pass.set == p2_pass.set));

    // A select chooses its victim from the state RAM word alone
    a_select_unforwarded :
    assert property (@(posedge i_clk)
        !i_rst_n || !p2_valid || p2_pass.kind != PASS_SELECT ||
        (u_lookup.p2_state == u_lookup.p2_ram_state &&
         !(state_write && p3.pass.set == p2_pass.set)));

    a_dest_read :
    assert property (@(posedge i_clk)
        !i_rst_n || !p2_valid || p2_pass.kind != PASS_SELECT || p2_pass.retq ||
        p2_pass.sct_set != chosen || dest_same);
  end

  // Reach the cases of the proof
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else if (state_now && state_write) begin
      written_r <= 1'b1;
    end
  end

  c_state_write :
  cover property (@(posedge i_clk)
      i_rst_n && p2_valid && p2_pass.set == chosen && state_now && state_write);
  c_state_capture :
  cover property (@(posedge i_clk)
      i_rst_n && p2_valid && p2_pass.set == chosen && u_lookup.u_state_array.fwd_valid_r &&
      !state_now && state_shadow_r != u_lookup.p2_ram_state);
  c_state_ram :
  cover property (@(posedge i_clk)
      i_rst_n && p2_valid && p2_pass.set == chosen && written_r &&
      !u_lookup.u_state_array.fwd_valid_r && !state_now);
  c_sct_other_set :
  cover property (@(posedge i_clk)
      i_rst_n && p2_valid && p2_pass.sct_set == chosen && sct_now && sct_write &&
      p3.pass.set != p2_pass.set);

endmodule
