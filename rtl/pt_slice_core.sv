// Slice pipeline

module pt_slice_core
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Slice number, configuration and injection, each from the boundary's register stage
  input slice_t                      i_slice_id,
  input cfg_t                        i_cfg,
  input way_mask_t [  NUM_PARTS-1:0] i_alloc_ways,
  input logic                        i_retain,
  input inj_t                        i_data_inj,
  input logic                        i_tag_inj_arm,
  input logic      [SLICE_TAG_W-1:0] i_tag_inj_flip,

  // Line requests from the input buffer
  input  logic      i_req_valid,
  output logic      o_req_pop,
  input  line_req_t i_req,

  // Read halves and write acks, each from a drive flop, one a credit of the crossbar
  output logic     o_rd_valid,
  output rd_resp_t o_rd,
  input  logic     i_rd_credit,
  output logic     o_wack_valid,
  output wr_ack_t  o_wack,
  input  logic     i_wack_credit,

  // Memory reads on credits, and fills from the boundary's capture flop
  output logic      o_mrd_valid,
  output mem_rd_t   o_mrd,
  input  logic      i_mrd_credit,
  input  logic      i_fill_valid,
  input  mem_fill_t i_fill,

  // Write-backs on credits; a credit frees the oldest entry of the write-back buffer
  output logic      o_wb_valid,
  output wb_entry_t o_wb,
  input  logic      i_wb_credit,

  // Set-walker operations, the ways and lines the walker holds, and drain tracking
  input  logic                        i_wop_valid,
  output logic                        o_wop_ready,
  input  walk_op_t                    i_wop,
  output logic                        o_wres_valid,
  output walk_res_t                   o_wres,
  output logic                        o_wb_push_valid,
  output line_addr_t                  o_wb_push_addr,
  input  logic       [WALK_HOLDS-1:0] i_hold_valid,
  input  set_t       [WALK_HOLDS-1:0] i_hold_set,
  input  way_t       [WALK_HOLDS-1:0] i_hold_way,
  input  logic       [WALK_HOLDS-1:0] i_hold_addr_valid,
  input  line_addr_t [WALK_HOLDS-1:0] i_hold_addr,
  output logic       [  NUM_MSHR-1:0] o_mshr_busy,
  output logic       [  NUM_MSHR-1:0] o_mshr_free,
  output logic                        o_retq_empty,
  output logic       [       WBB_W:0] o_wbb_count,
  output logic                        o_wbb_free,

  // Errors, injection done and counter events, each from a flop
  output logic       [SLICE_ERR_SRC-1:0] o_err_valid,
  output err_rep_t   [SLICE_ERR_SRC-1:0] o_err,
  output logic       [  CORRECTED_W-1:0] o_corrected,
  output logic                           o_inj_done,
  output slice_evt_t                     o_evt,

  // Reads for requesters, from their grant to their data, and lines they found poisoned.
  // Grants and releases are reported a cycle late. While i_read_hold is set no such read is
  // granted.
  output logic        o_read_grant,
  output logic        o_read_release,
  output logic        o_read_done,
  output logic        o_poison_valid,
  output poison_rep_t o_poison,
  input  logic        i_read_hold,

  // Status. o_idle_next is the idle state of this cycle, which the boundary registers with
  // the walker's.
  output logic o_init_done,
  output logic o_idle_next,
  output logic o_empty
);


  localparam int unsigned WACK_W = $bits(wr_ack_t);

  // MSHR file view
  logic         [    NUM_MSHR-1:0] mshr_valid;
  line_addr_t   [    NUM_MSHR-1:0] mshr_addr;
  logic         [    NUM_MSHR-1:0] mshr_rd_mergeable;
  logic         [    NUM_MSHR-1:0] mshr_wr_mergeable;
  logic                            mshr_alloc_ready;
  mshr_idx_t                       mshr_alloc_idx;
  logic         [    NUM_MSHR-1:0] resv_valid;
  set_t         [    NUM_MSHR-1:0] resv_set;
  way_t         [    NUM_MSHR-1:0] resv_way;
  logic         [    NUM_MSHR-1:0] victim_valid;
  line_addr_t   [    NUM_MSHR-1:0] victim_addr;
  logic                            mop_valid;
  logic                            mop_ready;
  mop_t                            mop;
  logic                            ret_valid;
  logic                            ret_ready;
  rd_resp_t                        ret;
  logic                            mshr_wb_valid;
  logic                            mshr_wb_ready;
  wb_entry_t                       mshr_wb;
  logic                            mshr_idle;

  // Retention queue view
  logic                            retq_room;
  logic         [      RETQ_W-1:0] retq_push_idx;
  logic                            retq_push;
  retq_push_t                      retq_push_data;
  logic         [  RETQ_DEPTH-1:0] retq_cam_valid;
  line_addr_t   [  RETQ_DEPTH-1:0] retq_cam_addr;
  logic         [  RETQ_DEPTH-1:0] retq_resv_valid;
  set_t         [  RETQ_DEPTH-1:0] retq_resv_set;
  way_t         [  RETQ_DEPTH-1:0] retq_resv_way;
  logic         [  RETQ_DEPTH-1:0] retq_victim_valid;
  line_addr_t   [  RETQ_DEPTH-1:0] retq_victim_addr;
  logic                            retq_pass_valid;
  logic                            retq_pass_ready;
  retq_pass_t                      retq_pass;
  logic                            retq_wb_valid;
  logic                            retq_wb_ready;
  wb_entry_t                       retq_wb;
  logic                            retq_empty;
  logic         [  RETQ_DEPTH-1:0] retq_cam_valid_q;
  logic         [  WALK_HOLDS-1:0] hold_addr_valid_q;

  // Pressure and decision
  set_t         [         SCT_K:0] prs_set;
  pressure_t    [         SCT_K:0] prs;
  sc_sweep_t                       sweep;
  logic                            sweep_valid;
  // The low sets' pressures are checked by the pressure array's own assertions and testbench;
  // the decision takes their registered destination flags
  /* verilator lint_off UNUSEDSIGNAL */
  pressure_t    [       SCT_K-1:0] low_p;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       SCT_K-1:0] low_dest;
  pressure_t                       upd_base;
  sc_decision_t                    decision;
  logic                            decide_sel;
  sct_row_t                        decide_row;
  logic                            upd_valid;
  set_t                            upd_set;
  logic                            upd_up;

  // Probe queue
  logic                            probe_room;
  logic                            probe_push;
  logic                            probe_valid;
  logic                            probe_ready;
  pass_t                           probe_pass;
  pass_need_t                      probe_need;
  logic                            probe_done;
  logic                            probe_served;
  logic         [ PROBE_DEPTH-1:0] probe_hit;
  logic                            probe_empty;
  logic                            probe_take;
  logic         [     PROBE_W-1:0] probe_take_idx;
  logic                            probe_queued;
  pass_need_t                      probe_queued_need;
  logic                            probe_queued_first;
  logic         [     PROBE_W-1:0] probe_queued_idx;
  logic                            probe_direct;
  pass_need_t                      probe_direct_need;

  // WBB view
  logic                            wbb_push_valid;
  logic                            wbb_push_ready;
  wb_entry_t                       wbb_push;
  logic         [         WBB_W:0] wbb_free_count;
  logic         [     NUM_WBB-1:0] wbb_cam_valid;
  line_addr_t   [     NUM_WBB-1:0] wbb_cam_addr;
  logic         [READOUT_DEPTH-1:0] readout_valid;
  line_addr_t   [READOUT_DEPTH-1:0] readout_addr;
  logic                            wbb_idle;

  // Arbiter
  logic                            p0_valid;
  pass_t                           p0_pass;
  logic                            return_reserve;
  logic                            wack_reserve;
  logic                            wbb_hold;
  logic                            wbb_hold_credit;
  logic                            replay_issue;

  // Lookup
  logic                            p1_valid;
  set_t                            p1_set;
  logic                            p2_valid;
  set_t                            p2_set;
  logic         [             1:0] new_in_flight;
  logic                            pipe_busy;
  logic                            inval_valid;
  set_t                            inval_set;
  way_t                            inval_way;
  victim_info_t                    inval_meta;
  logic                            p3_valid;
  stage3_t                         p3;
  logic                            p3_victim_valid;
  line_addr_t                      p3_victim_addr;
  victim_info_t                    p3_victim_info;
  tag_t                            p3_entry_tag;

  // Decision
  logic                            cmd_valid;
  mshr_cmd_t                       cmd;
  logic                            mres_valid;
  logic                            rres_valid;
  mres_t                           mres;
  logic                            dop_valid;
  dop_t                            dop;
  logic                            victim_read;
  logic                            victim_read_held;
  logic                            victim_hold_drop;
  line_addr_t                      victim_read_addr;
  logic                            wbb_credit;
  logic                            state_write;
  slice_state_t                    state_wdata;
  logic                            sct_write;
  set_t                            sct_wset;
  sct_row_t                        sct_wrow;
  logic                            wack_push;
  wr_ack_t                         wack_push_data;
  logic                            wack_release;
  logic                            return_release;

  // Replay queue
  logic         [REPLAY_DEPTH-1:0] replay_valid;
  line_addr_t   [REPLAY_DEPTH-1:0] replay_addr;
  logic         [      REPLAY_W:0] replay_count;
  logic                            replay_issue_valid;
  logic         [    REPLAY_W-1:0] replay_issue_idx;
  line_req_t                       replay_issue_req;
  pass_need_t                      replay_issue_need;
  logic                            replay_push;
  line_req_t                       replay_push_req;
  logic                            replay_requeue;
  logic                            replay_done;
  logic         [    REPLAY_W-1:0] replay_idx;
  logic                            replay_wake;
  logic         [    NUM_MSHR-1:0] mshr_valid_q;
  logic         [    NUM_MSHR-1:0] victim_valid_q;
  logic         [     NUM_WBB-1:0] wbb_cam_valid_q;

  // Return path and acks
  logic                            dres_valid;
  dres_t                           dres;
  logic                            return_room;
  logic                            return_idle;
  logic                            wack_room;
  logic                            wack_idle;
  logic         [      WACK_W-1:0] wack_out;
  logic                            victim_idle;
  logic                            init_done;
  logic                            wbb_free;
  logic                            ctrl_empty;
  logic                            empty_r;
  slice_evt_t                      ctrl_evt;
  slice_evt_t                      evt_r;

  // Errors and injection
  logic         [             1:0] data_err_valid;
  err_rep_t     [             1:0] data_err;
  logic                            data_inj_now;
  logic                            tag_inj_done;
  logic                            inj_done_r;
  logic                            tag_err_valid_r;
  err_rep_t                        tag_err_r;
  logic                            tag_err_valid;
  err_rep_t                        tag_err;
  logic                            fill_err_valid;
  err_rep_t                        fill_err;
  (* keep *)slice_t                          fill_err_slice_r;
  inj_t                            data_inj;
  logic                            fwd_valid;
  mshr_fwd_t                       fwd;
  walk_res_t                       ctrl_wres;

  pt_slice_arb u_arb (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_inval_valid    (inval_valid),
    .i_inval_set      (inval_set),
    .i_inval_way      (inval_way),
    .i_inval_meta     (inval_meta),
    .i_mop_valid      (mop_valid),
    .o_mop_ready      (mop_ready),
    .i_mop            (mop),
    .i_retq_valid     (retq_pass_valid),
    .o_retq_ready     (retq_pass_ready),
    .i_retq           (retq_pass),
    .i_probe_valid    (probe_valid),
    .o_probe_ready    (probe_ready),
    .i_probe          (probe_pass),
    .i_probe_need     (probe_need),
    .i_probe_queued   (probe_queued),
    .i_queued_need    (probe_queued_need),
    .i_queued_first   (probe_queued_first),
    .i_queued_idx     (probe_queued_idx),
    .i_probe_direct   (probe_direct),
    .i_direct_need    (probe_direct_need),
    .i_probe_take     (probe_take),
    .i_probe_take_idx (probe_take_idx),
    .i_wop_valid      (i_wop_valid),
    .o_wop_ready      (o_wop_ready),
    .i_wop            (i_wop),
    .i_replay_valid   (replay_issue_valid),
    .i_replay_idx     (replay_issue_idx),
    .i_replay_req     (replay_issue_req),
    .i_replay_need    (replay_issue_need),
    .o_replay_issue   (replay_issue),
    .i_req_valid      (i_req_valid),
    .o_req_ready      (o_req_pop),
    .i_req            (i_req),
    .i_replay_count   (replay_count),
    .i_new_in_flight  (new_in_flight),
    .i_return_room    (return_room),
    .i_read_hold      (i_read_hold),
    .i_wack_room      (wack_room),
    .i_wbb_hold_credit(wbb_hold_credit),
    .i_p1_valid       (p1_valid),
    .i_p1_set         (p1_set),
    .i_p2_valid       (p2_valid),
    .i_p2_set         (p2_set),
    .o_valid          (p0_valid),
    .o_pass           (p0_pass),
    .o_return_reserve (return_reserve),
    .o_wack_reserve   (wack_reserve),
    .o_wbb_hold       (wbb_hold),
    .o_init_done      (init_done)
  );

  pt_slice_lookup u_lookup (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (i_cfg),
    .i_alloc_ways       (i_alloc_ways),
    .i_valid            (p0_valid),
    .i_pass             (p0_pass),
    .i_mshr_valid       (mshr_valid),
    .i_mshr_addr        (mshr_addr),
    .i_resv_valid       (resv_valid),
    .i_resv_set         (resv_set),
    .i_resv_way         (resv_way),
    .i_victim_valid     (victim_valid),
    .i_victim_addr      (victim_addr),
    .i_retq_valid       (retq_cam_valid),
    .i_retq_addr        (retq_cam_addr),
    .i_retq_resv_valid  (retq_resv_valid),
    .i_retq_resv_set    (retq_resv_set),
    .i_retq_resv_way    (retq_resv_way),
    .i_retq_victim_valid(retq_victim_valid),
    .i_retq_victim_addr (retq_victim_addr),
    .i_hold_valid       (i_hold_valid),
    .i_hold_set         (i_hold_set),
    .i_hold_way         (i_hold_way),
    .i_hold_addr_valid  (i_hold_addr_valid),
    .i_hold_addr        (i_hold_addr),
    .i_wbb_valid        (wbb_cam_valid),
    .i_wbb_addr         (wbb_cam_addr),
    .i_readout_valid    (readout_valid),
    .i_readout_addr     (readout_addr),
    .i_replay_valid     (replay_valid),
    .i_replay_addr      (replay_addr),
    .i_state_write      (state_write),
    .i_state_wdata      (state_wdata),
    .i_sct_write        (sct_write),
    .i_sct_wset         (sct_wset),
    .i_sct_wrow         (sct_wrow),
    .o_prs_set          (prs_set),
    .i_prs              (prs),
    .i_upd_valid        (upd_valid),
    .i_upd_set          (upd_set),
    .i_upd_up           (upd_up),
    .o_upd_base         (upd_base),
    .i_inj_arm          (i_tag_inj_arm),
    .i_inj_flip         (i_tag_inj_flip),
    .o_inj_done         (tag_inj_done),
    .o_p1_valid         (p1_valid),
    .o_p1_set           (p1_set),
    .o_p2_valid         (p2_valid),
    .o_p2_set           (p2_set),
    .o_new_in_flight    (new_in_flight),
    .o_busy             (pipe_busy),
    .o_inval_valid      (inval_valid),
    .o_inval_set        (inval_set),
    .o_inval_way        (inval_way),
    .o_inval_meta       (inval_meta),
    .o_err_valid        (tag_err_valid),
    .o_err              (tag_err),
    .o_p3_valid         (p3_valid),
    .o_p3               (p3),
    .o_p3_victim_valid  (p3_victim_valid),
    .o_p3_victim_addr   (p3_victim_addr),
    .o_p3_victim_info   (p3_victim_info),
    .o_p3_entry_tag     (p3_entry_tag)
  );

  // Pressure counters, read at P1 and P2 and updated at P3
  pt_sc_pressure u_sc_pressure (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alpha      (i_cfg.alpha),
    .i_upd_valid  (upd_valid),
    .i_upd_set    (upd_set),
    .i_upd_base   (upd_base),
    .i_upd_up     (upd_up),
    .i_rd_set     (prs_set),
    .o_rd_p       (prs),
    .o_sweep      (sweep),
    .o_sweep_valid(sweep_valid),
    .o_low_p      (low_p),
    .o_low_dest   (low_dest)
  );

  // Retention decision for the victim of an MSHR select pass in P3. Other passes show it no
  // pointer, so its checks never see a row that was not yet written. The decision path
  // leaves out the victim's valid and retained bits, which come through a way multiplexer,
  // because the decision stage checks them itself when it retains.
  assign decide_sel = p3_valid && p3.pass.kind == PASS_SELECT && !p3.pass.retq;

  always_comb begin
    decide_row = p3.sct;
    for (int k = 0; k < SCT_K; k++) decide_row[k].valid = p3.sct[k].valid && decide_sel;
  end

  pt_sc_decide u_sc_decide (
    .i_enable         (i_retain),
    .i_limit          (i_cfg.sct_limit),
    .i_src_set        (p3.pass.set),
    .i_src_p          (p3.src_p),
    .i_victim_valid   (decide_sel && p3.victim_found),
    .i_victim_retained(1'b0),
    .i_row            (decide_row),
    .i_dest_p         (p3.dest_p),
    .i_sweep          (sweep),
    .i_sweep_valid    (sweep_valid),
    .i_low_dest       (low_dest),
    .i_retq_room      (retq_room),
    .o_decision       (decision)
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
    .i_mshr_valid      (mshr_valid),
    .i_mshr_addr       (mshr_addr),
    .i_rd_mergeable    (mshr_rd_mergeable),
    .i_wr_mergeable    (mshr_wr_mergeable),
    .i_alloc_ready     (mshr_alloc_ready),
    .i_alloc_idx       (mshr_alloc_idx),
    .i_wbb_credit      (wbb_credit),
    .i_decision        (decision),
    .i_retq_room       (retq_room),
    .i_retq_push_idx   (retq_push_idx),
    .o_retq_push       (retq_push),
    .o_retq_push_data  (retq_push_data),
    .i_probe_room      (probe_room),
    .i_probe_hit       (probe_hit),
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
    .o_wack_valid      (wack_push),
    .o_wack            (wack_push_data),
    .o_wack_release    (wack_release),
    .o_return_release  (return_release),
    .o_replay_push     (replay_push),
    .o_replay_req      (replay_push_req),
    .o_replay_requeue  (replay_requeue),
    .o_replay_done     (replay_done),
    .o_replay_idx      (replay_idx),
    .o_wres_valid      (o_wres_valid),
    .o_wres            (ctrl_wres),
    .o_evt             (ctrl_evt),
    .o_empty           (ctrl_empty)
  );

  // Probes of home misses with valid pointers
  pt_slice_probe u_probe (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_room        (probe_room),
    .i_push        (probe_push),
    .i_push_pass   (p3.pass),
    .i_push_row    (p3.sct),
    .i_push_mshr   (mshr_alloc_idx),
    .o_valid       (probe_valid),
    .i_ready       (probe_ready),
    .o_pass        (probe_pass),
    .o_need        (probe_need),
    .o_queued      (probe_queued),
    .o_queued_need (probe_queued_need),
    .o_queued_first(probe_queued_first),
    .o_queued_idx  (probe_queued_idx),
    .o_direct      (probe_direct),
    .o_direct_need (probe_direct_need),
    .i_done        (probe_done),
    .i_done_idx    (p3.pass.probe_idx),
    .i_served      (probe_served),
    .o_hit         (probe_hit),
    .o_push_take   (probe_take),
    .o_push_idx    (probe_take_idx),
    .o_empty       (probe_empty)
  );

  // Retention queue
  pt_retq u_retq (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_push_valid  (retq_push),
    .i_push        (retq_push_data),
    .o_room        (retq_room),
    .o_push_idx    (retq_push_idx),
    .i_data_valid  (dres_valid && dres.dst == DDST_RETQ),
    .i_data        (dres),
    .o_cam_valid   (retq_cam_valid),
    .o_cam_addr    (retq_cam_addr),
    .o_resv_valid  (retq_resv_valid),
    .o_resv_set    (retq_resv_set),
    .o_resv_way    (retq_resv_way),
    .o_victim_valid(retq_victim_valid),
    .o_victim_addr (retq_victim_addr),
    .o_pass_valid  (retq_pass_valid),
    .i_pass_ready  (retq_pass_ready),
    .o_pass        (retq_pass),
    .i_res_valid   (rres_valid),
    .i_res         (mres),
    .o_wb_valid    (retq_wb_valid),
    .i_wb_ready    (retq_wb_ready),
    .o_wb          (retq_wb),
    .o_empty       (retq_empty)
  );

  // Wake replayed requests when an MSHR, victim, WBB entry, retention entry or walker line
  // is released
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_valid_q      <= '0;
      victim_valid_q    <= '0;
      wbb_cam_valid_q   <= '0;
      retq_cam_valid_q  <= '0;
      hold_addr_valid_q <= '0;
    end else begin
      mshr_valid_q      <= mshr_valid;
      victim_valid_q    <= victim_valid;
      wbb_cam_valid_q   <= wbb_cam_valid;
      retq_cam_valid_q  <= retq_cam_valid;
      hold_addr_valid_q <= i_hold_addr_valid;
    end
  end

  assign replay_wake = (|(mshr_valid_q & ~mshr_valid)) || (|(victim_valid_q & ~victim_valid)) ||
      (|(wbb_cam_valid_q & ~wbb_cam_valid)) || (|(retq_cam_valid_q & ~retq_cam_valid)) ||
      (|(hold_addr_valid_q & ~i_hold_addr_valid));

  pt_replay_queue u_replay_queue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_valid      (replay_valid),
    .o_addr       (replay_addr),
    .o_count      (replay_count),
    .o_issue_valid(replay_issue_valid),
    .o_issue_idx  (replay_issue_idx),
    .o_issue_req  (replay_issue_req),
    .o_issue_need (replay_issue_need),
    .i_issue      (replay_issue),
    .i_push       (replay_push),
    .i_push_req   (replay_push_req),
    .i_requeue    (replay_requeue),
    .i_done       (replay_done),
    .i_entry_idx  (replay_idx),
    .i_wake       (replay_wake)
  );

  pt_mshr_file u_mshr_file (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_valid       (mshr_valid),
    .o_addr        (mshr_addr),
    .o_rd_mergeable(mshr_rd_mergeable),
    .o_wr_mergeable(mshr_wr_mergeable),
    .o_alloc_ready (mshr_alloc_ready),
    .o_alloc_idx   (mshr_alloc_idx),
    .o_resv_valid  (resv_valid),
    .o_resv_set    (resv_set),
    .o_resv_way    (resv_way),
    .o_victim_valid(victim_valid),
    .o_victim_addr (victim_addr),
    .i_cmd_valid   (cmd_valid),
    .i_cmd         (cmd),
    .o_mop_valid   (mop_valid),
    .i_mop_ready   (mop_ready),
    .o_mop         (mop),
    .i_mres_valid  (mres_valid),
    .i_mres        (mres),
    .o_mrd_valid   (o_mrd_valid),
    .o_mrd         (o_mrd),
    .i_mrd_credit  (i_mrd_credit),
    .i_fill_valid  (i_fill_valid),
    .i_fill        (i_fill),
    .o_ret_valid   (ret_valid),
    .i_ret_ready   (ret_ready),
    .o_ret         (ret),
    .o_wb_valid    (mshr_wb_valid),
    .i_wb_ready    (mshr_wb_ready),
    .o_wb          (mshr_wb),
    .i_fwd_valid   (fwd_valid),
    .i_fwd         (fwd),
    .o_err_valid   (fill_err_valid),
    .o_err         (fill_err),
    .o_busy        (o_mshr_busy),
    .o_free        (o_mshr_free),
    .o_idle        (mshr_idle)
  );

  // A retained victim forwarded into the MSHR of its line
  assign fwd_valid  = dres_valid && dres.dst == DDST_FWD;
  assign fwd.idx    = dres.slot[MSHR_W-1:0];
  assign fwd.half   = dres.half;
  assign fwd.dirty  = dres.dirty;
  assign fwd.poison = dres.poison;
  assign fwd.data   = dres.data;

  pt_data_array u_data_array (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_dop_valid   (dop_valid),
    .i_dop         (dop),
    .o_dres_valid  (dres_valid),
    .o_dres        (dres),
    .i_inj         (data_inj),
    .o_inj_now     (data_inj_now),
    .o_err_valid   (data_err_valid),
    .o_err         (data_err),
    .o_corrected   (o_corrected),
    .o_read_done   (o_read_done),
    .o_poison_valid(o_poison_valid),
    .o_poison      (o_poison)
  );

  // Register the grants and releases, which come late in their cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_grant   <= 1'b0;
      o_read_release <= 1'b0;
    end else begin
      o_read_grant   <= return_reserve;
      o_read_release <= return_release;
    end
  end

  // Route an armed injection to the data array, which registers its flips itself
  always_comb begin
    data_inj     = i_data_inj;
    data_inj.arm = i_data_inj.arm && !i_data_inj.tag;
  end

  pt_return_queue u_return_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_reserve   (return_reserve),
    .i_release   (return_release),
    .o_room      (return_room),
    .i_dres_valid(dres_valid),
    .i_dres      (dres),
    .i_ret_valid (ret_valid),
    .o_ret_ready (ret_ready),
    .i_ret       (ret),
    .o_rd_valid  (o_rd_valid),
    .o_rd        (o_rd),
    .i_rd_credit (i_rd_credit),
    .o_idle      (return_idle)
  );

  pt_slice_fifo #(
    .WIDTH  (WACK_W),
    .DEPTH  (WACK_DEPTH),
    .CREDITS(WACK_CREDITS)
  ) u_wack_queue (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reserve(wack_reserve),
    .i_release(wack_release),
    .o_room   (wack_room),
    .i_push   (wack_push),
    .i_data   (wack_push_data),
    .o_valid  (o_wack_valid),
    .o_data   (wack_out),
    .i_credit (i_wack_credit),
    .o_idle   (wack_idle)
  );

  assign o_wack = wr_ack_t'(wack_out);

  pt_slice_victim u_victim (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_read       (victim_read),
    .i_read_held  (victim_read_held),
    .i_addr       (victim_read_addr),
    .o_credit     (wbb_credit),
    .i_hold       (wbb_hold),
    .i_hold_drop  (victim_hold_drop),
    .o_hold_credit(wbb_hold_credit),
    .i_dres_valid (dres_valid),
    .i_dres       (dres),
    .i_mshr_valid (mshr_wb_valid),
    .o_mshr_ready (mshr_wb_ready),
    .i_mshr       (mshr_wb),
    .i_retq_valid (retq_wb_valid),
    .o_retq_ready (retq_wb_ready),
    .i_retq       (retq_wb),
    .o_push_valid (wbb_push_valid),
    .i_push_ready (wbb_push_ready),
    .o_push       (wbb_push),
    .i_free_count (wbb_free_count),
    .o_cam_valid  (readout_valid),
    .o_cam_addr   (readout_addr),
    .o_idle       (victim_idle)
  );

  pt_wbb u_wbb (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(wbb_push_valid),
    .o_push_ready(wbb_push_ready),
    .i_push      (wbb_push),
    .o_free_count(wbb_free_count),
    .o_cam_valid (wbb_cam_valid),
    .o_cam_addr  (wbb_cam_addr),
    .o_mem_valid (o_wb_valid),
    .o_mem       (o_wb),
    .i_mem_credit(i_wb_credit),
    .o_free      (wbb_free),
    .o_idle      (wbb_idle)
  );

  // Status, errors, injection and events leave from flops. The tag lookup's error report is
  // the one source formed behind its flops, and it takes one more cycle here.
  assign o_idle_next = !p0_valid && !pipe_busy && (replay_count == '0) && mshr_idle && wbb_idle &&
      return_idle && wack_idle && victim_idle && retq_empty && probe_empty;
  assign o_init_done = init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r         <= 1'b0;
      evt_r           <= '0;
      inj_done_r      <= 1'b0;
      tag_err_valid_r <= 1'b0;
    end else begin
      empty_r         <= ctrl_empty;
      evt_r           <= ctrl_evt;
      inj_done_r      <= data_inj_now || tag_inj_done;
      tag_err_valid_r <= tag_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_err_valid) begin
      tag_err_r       <= tag_err;
      tag_err_r.slice <= i_slice_id;
    end
  end

  // Give the fill report's slice field a flop of its own, because the stage's copy of the
  // slice number fans out across the slice
  always_ff @(posedge i_clk) begin
    fill_err_slice_r <= i_slice_id;
  end

  assign o_empty    = empty_r;
  assign o_evt      = evt_r;
  assign o_inj_done = inj_done_r;

  // Tell the walker which of its operations read a line out, and when each line enters the
  // write-back buffer, where the hazard compare sees it from the next cycle
  always_comb begin
    o_wres         = ctrl_wres;
    o_wres.readout = victim_read || victim_read_held;
  end

  assign o_wb_push_valid = wbb_push_valid && wbb_push_ready;
  assign o_wb_push_addr  = wbb_push.addr;

  // Walker drain tracking
  assign o_retq_empty    = retq_empty;
  assign o_wbb_count     = (WBB_W + 1)'(NUM_WBB) - wbb_free_count;
  assign o_wbb_free      = wbb_free;

  // Error reports: data words of the older and the younger half, tags, fills. The tag and
  // fill reports carry the slice's number; a data report's slice field counts its words.
  always_comb begin
    o_err_valid    = {fill_err_valid, tag_err_valid_r, data_err_valid};
    o_err[0]       = data_err[0];
    o_err[1]       = data_err[1];
    o_err[2]       = tag_err_r;
    o_err[3]       = fill_err;
    o_err[3].slice = fill_err_slice_r;
  end

`ifndef SYNTHESIS
  // A pass keeps the slice busy while it is in the lookup's three stages
  a_busy_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p0_valid |-> !o_idle_next [* 4]);

  // A miss never takes an MSHR while its line is on the way to or in the WBB, because its
  // memory read could then pass the write-back. An entry marked mem_err reads no memory.
  function automatic logic readout_holds(input line_addr_t addr,
                                         input logic [READOUT_DEPTH-1:0] valid,
                                         input line_addr_t [READOUT_DEPTH-1:0] entry);
    for (int v = 0; v < READOUT_DEPTH; v++) begin
      if (valid[v] && entry[v] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic wbb_holds(input line_addr_t addr, input logic [NUM_WBB-1:0] valid,
                                     input line_addr_t [NUM_WBB-1:0] entry);
    for (int b = 0; b < NUM_WBB; b++) begin
      if (valid[b] && entry[b] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_alloc_no_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_valid && cmd.cmd == MCMD_ALLOC && !cmd.mem_err |->
      !readout_holds(cmd.addr, readout_valid, readout_addr) &&
      !wbb_holds(cmd.addr, wbb_cam_valid, wbb_cam_addr));

  // The walker's read hold ends only while fewer probing misses can wait than there are
  // poisoned-line slots, so a miss whose probe the hold stops leaves a slot to finish
  if (PROBE_DEPTH >= POISON_SLOTS) begin : g_hold_bound
    $error("PROBE_DEPTH must stay below POISON_SLOTS");
  end

  // Nothing is accepted before the initialization walk ends
  a_init_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_pop |-> o_init_done);

  // No line is retained while a walk runs. The controller raises noretain with the walk's
  // start, so the walker's start settle covers every retention decided before it.
  a_noretain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retq_push |-> !i_cfg.noretain);

  // A line read out to the write-back buffer at P3 arrives there well within the walker's end
  // settle, which counts the buffer only after it. A victim forwarded during a walk goes to the
  // buffer as well.
  logic [3:0] victim_due_r;
  logic [5:0] victim_age_r;
  logic       victim_arrive;

  assign victim_arrive = dres_valid && dres.half &&
      (dres.dst == DDST_VICTIM || (dres.dst == DDST_FWD && dres.writeback));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_due_r <= '0;
      victim_age_r <= '0;
    end else begin
      victim_due_r <= victim_due_r + 4'(victim_read || victim_read_held) - 4'(victim_arrive);
      if (victim_arrive || victim_due_r == '0) victim_age_r <= '0;
      else victim_age_r <= victim_age_r + 1'b1;
    end
  end

  a_victim_in_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      victim_age_r < 6'(pt_walk_pkg::WALK_END_SETTLE / 2));

  // Data commands leave one cycle after a pass in P3
  a_dop_from_p3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dop_valid |-> $past(p3_valid));

  // The retention decision sees the current pressure of its home set and of every pointer's
  // destination: the counter as written, or the value of the update still pending
  function automatic logic pressures_current(
      input set_t src_set, input pressure_t src_p, input sct_row_t row,
      input pressure_t [SCT_K-1:0] dest_p, input pressure_t [NUM_SETS-1:0] counts,
      input logic pend_valid, input set_t pend_set, input pressure_t pend_p);
    logic ok;
    ok = src_p ==
        pt_sc_pkg::pressure_follow(counts[src_set], src_set, pend_valid, pend_set, pend_p);
    for (int k = 0; k < SCT_K; k++) begin
      if (row[k].valid) begin
        ok &= dest_p[k] == pt_sc_pkg::pressure_follow(counts[row[k].dest], row[k].dest, pend_valid,
                                                      pend_set, pend_p);
      end
    end
    return ok;
  endfunction

  a_decide_pressures :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_sel |-> pressures_current(
      p3.pass.set,
      p3.src_p,
      p3.sct,
      p3.dest_p,
      u_sc_pressure.count_r,
      u_sc_pressure.upd_valid_r,
      u_sc_pressure.upd_set_r,
      u_sc_pressure.upd_p_r
  ));
`endif

endmodule
