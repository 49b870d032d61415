// Line ownership proof harness

// The harness joins the hazard CAM and the decision stage with the P1 to P3 registers of the
// lookup, and stands in for the MSHR file with its valid bits and lines alone. An entry is
// taken by MCMD_ALLOC at the offered index, shown from the cycle after P3, and left by a
// probe hit or by a free that may come in any cycle. An allocation marked mem_err without
// probes only answers an error, and the MSHR file keeps it out of the CAM.
module own_check
  import pt_pkg::*;
  import pt_slice_pkg::*;
  import pt_sc_pkg::*;
#(
  parameter int unsigned LOW_W = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // Passes into P1, and what the harness does not model, set freely in every cycle
  input logic                            i_valid,
  input pass_t                           i_pass,
  input stage3_t                         i_p3_free,
  input cfg_t                            i_cfg,
  input logic                            i_victim_valid,
  input line_addr_t                      i_victim_addr,
  input victim_info_t                    i_victim_info,
  input tag_t                            i_entry_tag,
  input logic         [    NUM_MSHR-1:0] i_rd_mergeable,
  input logic         [    NUM_MSHR-1:0] i_wr_mergeable,
  input logic                            i_alloc_ready,
  input mshr_idx_t                       i_alloc_idx,
  input logic         [    NUM_MSHR-1:0] i_free,
  input logic                            i_wbb_credit,
  input sc_decision_t                    i_decision,
  input logic                            i_retq_room,
  input logic         [      RETQ_W-1:0] i_retq_push_idx,
  input logic                            i_probe_room,
  input logic         [ PROBE_DEPTH-1:0] i_probe_hit,
  input set_t                            i_cam_set,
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
  input logic                            i_p3_victim,
  input line_addr_t                      i_p3_victim_addr
);

  logic                                          started_r = 1'b0;

  // Lookup registers
  logic                                          p1_valid_r;
  logic                                          p2_valid_r;
  logic                                          p3_valid_r;
  pass_t                                         p1_pass_r;
  pass_t                                         p2_pass_r;
  stage3_t                                       p3_r;
  stage3_t                                       p3;

  // Hazard CAM results in P2
  logic                                          cam_mshr_hit;
  mshr_idx_t                                     cam_mshr_idx;
  logic                                          cam_victim_hit;
  logic                                          cam_wbb_hit;
  logic                                          cam_replay_hit;
  logic                                          cam_retq_hit;
  logic                                          cam_hold_hit;
  logic                                          cam_older_p2;
  logic                                          cam_older_p3;
  logic                                          cam_way_resv;
  logic                                          cam_way_busy;
  logic                                          cam_way_held;
  logic                                          cam_line_busy;
  way_mask_t                                     cam_resv_ways;
  way_mask_t                                     cam_held_ways;

  // MSHR file view, of lines that differ in their lowest LOW_W bits only
  logic         [       NUM_MSHR-1:0]            mshr_valid_r;
  logic         [       NUM_MSHR-1:0][LOW_W-1:0] mshr_low_r;
  line_addr_t   [       NUM_MSHR-1:0]            mshr_addr;
  logic         [LINE_ADDR_W-1:LOW_W]            chosen_high;

  // Decision stage outputs
  logic                                          retq_push;
  retq_push_t                                    retq_push_data;
  logic                                          probe_push;
  logic                                          probe_done;
  logic                                          probe_served;
  logic                                          cmd_valid;
  mshr_cmd_t                                     cmd;
  logic                                          mres_valid;
  logic                                          rres_valid;
  mres_t                                         mres;
  logic                                          dop_valid;
  dop_t                                          dop;
  logic                                          victim_read;
  logic                                          victim_read_held;
  logic                                          victim_hold_drop;
  line_addr_t                                    victim_read_addr;
  logic                                          state_write;
  slice_state_t                                  state_wdata;
  logic                                          sct_write;
  set_t                                          sct_wset;
  sct_row_t                                      sct_wrow;
  logic                                          upd_valid;
  set_t                                          upd_set;
  logic                                          upd_up;
  logic                                          wack_valid;
  wr_ack_t                                       wack;
  logic                                          wack_release;
  logic                                          return_release;
  logic                                          replay_push;
  line_req_t                                     replay_req;
  logic                                          replay_requeue;
  logic                                          replay_done;
  logic         [       REPLAY_W-1:0]            replay_idx;
  logic                                          wres_valid;
  walk_res_t                                     wres;
  slice_evt_t                                    evt;
  logic                                          empty;

  logic                                          alloc;
  mshr_idx_t                                     first;
  mshr_idx_t                                     second;

  // Hold two entries and the high line bits, chosen freely at the start
  always_ff @(posedge i_clk) begin
    first       <= first;
    second      <= second;
    chosen_high <= chosen_high;
  end

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment: reset first; the MSHR file offers a free entry; passes work on 2**LOW_W lines
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (first != second);
    if (i_rst_n) begin
      assume (!i_alloc_ready || !mshr_valid_r[i_alloc_idx]);
      assume (i_pass.addr[LINE_ADDR_W-1:LOW_W] == chosen_high);
    end
  end

  // Move passes from P1 to P3 as the lookup does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_valid;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_pass_r      <= i_pass;
    p2_pass_r      <= p1_pass_r;
    p3_r.pass      <= p2_pass_r;
    p3_r.mshr_hit  <= cam_mshr_hit;
    p3_r.mshr_idx  <= cam_mshr_idx;
    p3_r.mshr_live <= mshr_valid_r[cam_mshr_idx];
    p3_r.older_p2  <= cam_older_p2;
    p3_r.older_p3  <= cam_older_p3;
  end

  // Take the lookup results that the property does not rest on freely
  always_comb begin
    p3           = i_p3_free;
    p3.pass      = p3_r.pass;
    p3.mshr_hit  = p3_r.mshr_hit;
    p3.mshr_idx  = p3_r.mshr_idx;
    p3.mshr_live = p3_r.mshr_live;
    p3.older_p2  = p3_r.older_p2;
    p3.older_p3  = p3_r.older_p3;
  end

  pt_hazard_cam u_hazard_cam (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_addr             (p1_pass_r.addr),
    .i_set              (i_cam_set),
    .i_way              (p1_pass_r.way),
    .i_from_replay      (p1_pass_r.from_replay),
    .i_mshr_valid       (mshr_valid_r),
    .i_mshr_addr        (mshr_addr),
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
    .i_p2_req           (p2_valid_r && p2_pass_r.kind inside {PASS_REQ, PASS_PROBE}),
    .i_p2_addr          (p2_pass_r.addr),
    .i_p3_req           (p3_valid_r && p3_r.pass.kind inside {PASS_REQ, PASS_PROBE}),
    .i_p3_addr          (p3_r.pass.addr),
    .i_p3_select        (p3_valid_r && p3_r.pass.kind == PASS_SELECT && p3.victim_found),
    .i_p3_select_set    (p3_r.pass.set),
    .i_p3_select_way    (p3.victim_way),
    .i_p3_victim        (i_p3_victim),
    .i_p3_victim_addr   (i_p3_victim_addr),
    .i_p2_install       (p2_valid_r && p2_pass_r.kind == PASS_INSTALL),
    .i_p2_install_set   (p2_pass_r.set),
    .i_p2_install_way   (p2_pass_r.way),
    .i_p3_install       (p3_valid_r && p3_r.pass.kind == PASS_INSTALL),
    .i_p3_install_set   (p3_r.pass.set),
    .i_p3_install_way   (p3_r.pass.way),
    .o_way_busy         (cam_way_busy),
    .o_way_held         (cam_way_held),
    .o_line_busy        (cam_line_busy),
    .o_mshr_hit         (cam_mshr_hit),
    .o_mshr_idx         (cam_mshr_idx),
    .o_victim_hit       (cam_victim_hit),
    .o_wbb_hit          (cam_wbb_hit),
    .o_replay_hit       (cam_replay_hit),
    .o_retq_hit         (cam_retq_hit),
    .o_hold_hit         (cam_hold_hit),
    .o_older_p2         (cam_older_p2),
    .o_older_p3         (cam_older_p3),
    .o_way_resv         (cam_way_resv),
    .o_resv_ways        (cam_resv_ways),
    .o_held_ways        (cam_held_ways)
  );

  pt_slice_ctrl u_ctrl (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (i_cfg),
    .i_valid           (p3_valid_r),
    .i_p3              (p3),
    .i_victim_valid    (i_victim_valid),
    .i_victim_addr     (i_victim_addr),
    .i_victim_info     (i_victim_info),
    .i_entry_tag       (i_entry_tag),
    .i_mshr_valid      (mshr_valid_r),
    .i_mshr_addr       (mshr_addr),
    .i_rd_mergeable    (i_rd_mergeable),
    .i_wr_mergeable    (i_wr_mergeable),
    .i_alloc_ready     (i_alloc_ready),
    .i_alloc_idx       (i_alloc_idx),
    .i_wbb_credit      (i_wbb_credit),
    .i_decision        (i_decision),
    .i_retq_room       (i_retq_room),
    .i_retq_push_idx   (i_retq_push_idx),
    .o_retq_push       (retq_push),
    .o_retq_push_data  (retq_push_data),
    .i_probe_room      (i_probe_room),
    .i_probe_hit       (i_probe_hit),
    .o_probe_push      (probe_push),
    .o_probe_done      (probe_done),
    .o_probe_served    (probe_served),
    .o_cmd_valid       (cmd_valid),
    .o_cmd             (cmd),
    .o_mres_valid      (mres_valid),
    .o_rres_valid      (rres_valid),
    .o_mres            (mres),
    .o_dop_valid       (dop_valid),
    .o_dop             (dop),
    .o_victim_read     (victim_read),
    .o_victim_read_held(victim_read_held),
    .o_victim_hold_drop(victim_hold_drop),
    .o_victim_addr     (victim_read_addr),
    .o_state_write     (state_write),
    .o_state_wdata     (state_wdata),
    .o_sct_write       (sct_write),
    .o_sct_wset        (sct_wset),
    .o_sct_wrow        (sct_wrow),
    .o_upd_valid       (upd_valid),
    .o_upd_set         (upd_set),
    .o_upd_up          (upd_up),
    .o_wack_valid      (wack_valid),
    .o_wack            (wack),
    .o_wack_release    (wack_release),
    .o_return_release  (return_release),
    .o_replay_push     (replay_push),
    .o_replay_req      (replay_req),
    .o_replay_requeue  (replay_requeue),
    .o_replay_done     (replay_done),
    .o_replay_idx      (replay_idx),
    .o_wres_valid      (wres_valid),
    .o_wres            (wres),
    .o_evt             (evt),
    .o_empty           (empty)
  );

  // Keep the MSHR file's valid bits and lines
  assign alloc = cmd_valid && cmd.cmd == MCMD_ALLOC && !(cmd.mem_err && !cmd.probing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_valid_r <= '0;
    end else begin
      mshr_valid_r <= mshr_valid_r & ~i_free;
      if (cmd_valid && cmd.cmd == MCMD_PROBE_HIT) mshr_valid_r[cmd.idx] <= 1'b0;
      if (alloc) mshr_valid_r[cmd.idx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) mshr_low_r[cmd.idx] <= cmd.addr[LOW_W-1:0];
  end

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) mshr_addr[m] = {chosen_high, mshr_low_r[m]};
  end

  // Invariants: passes in P1 to P3 keep the lines the environment gave them
  a_p1_line :
  assert property (@(posedge i_clk) !i_rst_n || !p1_valid_r ||
      p1_pass_r.addr[LINE_ADDR_W-1:LOW_W] == chosen_high);
  a_p2_line :
  assert property (@(posedge i_clk) !i_rst_n || !p2_valid_r ||
      p2_pass_r.addr[LINE_ADDR_W-1:LOW_W] == chosen_high);
  a_p3_line :
  assert property (@(posedge i_clk) !i_rst_n || !p3_valid_r ||
      p3_r.pass.addr[LINE_ADDR_W-1:LOW_W] == chosen_high);

  // A line has at most one valid MSHR, the CAM matches at most one, and a request allocates
  // only while no MSHR holds its line. The two entries are any pair, so the pair properties
  // hold for every pair.
  a_one_mshr_per_line :
  assert property (@(posedge i_clk) !i_rst_n || !mshr_valid_r[first] || !mshr_valid_r[second] ||
      mshr_addr[first] != mshr_addr[second]);
  a_alloc_unowned :
  assert property (@(posedge i_clk) !i_rst_n || !alloc || !mshr_valid_r[first] ||
      mshr_addr[first] != cmd.addr);
  a_cam_one_match :
  assert property (@(posedge i_clk) !i_rst_n ||
      !(u_hazard_cam.mshr_match_r[first] && u_hazard_cam.mshr_match_r[second]));

endmodule
