// Slice lookup stages P1 and P2

module pt_slice_lookup
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  // Lookups use the masks, the lock and the policy only. The allocation mask of each
  // partition comes formed from the configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t                      i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input way_mask_t [NUM_PARTS-1:0] i_alloc_ways,

  // Pass granted at P0
  input logic  i_valid,
  input pass_t i_pass,

  // MSHR entries
  input logic       [NUM_MSHR-1:0] i_mshr_valid,
  input line_addr_t [NUM_MSHR-1:0] i_mshr_addr,
  input logic       [NUM_MSHR-1:0] i_resv_valid,
  input set_t       [NUM_MSHR-1:0] i_resv_set,
  input way_t       [NUM_MSHR-1:0] i_resv_way,
  input logic       [NUM_MSHR-1:0] i_victim_valid,
  input line_addr_t [NUM_MSHR-1:0] i_victim_addr,

  // Retention-queue entries
  input logic       [RETQ_DEPTH-1:0] i_retq_valid,
  input line_addr_t [RETQ_DEPTH-1:0] i_retq_addr,
  input logic       [RETQ_DEPTH-1:0] i_retq_resv_valid,
  input set_t       [RETQ_DEPTH-1:0] i_retq_resv_set,
  input way_t       [RETQ_DEPTH-1:0] i_retq_resv_way,
  input logic       [RETQ_DEPTH-1:0] i_retq_victim_valid,
  input line_addr_t [RETQ_DEPTH-1:0] i_retq_victim_addr,

  // Set-walker holds
  input logic       [WALK_HOLDS-1:0] i_hold_valid,
  input set_t       [WALK_HOLDS-1:0] i_hold_set,
  input way_t       [WALK_HOLDS-1:0] i_hold_way,
  input logic       [WALK_HOLDS-1:0] i_hold_addr_valid,
  input line_addr_t [WALK_HOLDS-1:0] i_hold_addr,

  // WBB and replay-queue entries
  input logic       [      NUM_WBB-1:0] i_wbb_valid,
  input line_addr_t [      NUM_WBB-1:0] i_wbb_addr,
  input logic       [READOUT_DEPTH-1:0] i_readout_valid,
  input line_addr_t [READOUT_DEPTH-1:0] i_readout_addr,
  input logic       [ REPLAY_DEPTH-1:0] i_replay_valid,
  input line_addr_t [ REPLAY_DEPTH-1:0] i_replay_addr,

  // State and SCT writes from P3
  input logic         i_state_write,
  input slice_state_t i_state_wdata,
  input logic         i_sct_write,
  input set_t         i_sct_wset,
  input sct_row_t     i_sct_wrow,

  // Pressure reads (the home set at P1, the row's destinations at P2) of the counters as
  // written, and the update made at P3 of the pass in P3 with the counter's value before it
  output set_t      [SCT_K:0] o_prs_set,
  input  pressure_t [SCT_K:0] i_prs,
  input  logic                i_upd_valid,
  input  set_t                i_upd_set,
  input  logic                i_upd_up,
  output pressure_t           o_upd_base,

  // Tag error injection: flip the armed bits of the next tag entry written, and report it
  // in the next cycle
  input  logic                   i_inj_arm,
  input  logic [SLICE_TAG_W-1:0] i_inj_flip,
  output logic                   o_inj_done,

  // Pipeline view for the arbiter
  output logic       o_p1_valid,
  output set_t       o_p1_set,
  output logic       o_p2_valid,
  output set_t       o_p2_set,
  output logic [1:0] o_new_in_flight,
  output logic       o_busy,

  // Tag invalidation request, taken by the arbiter in the next cycle, and its error report
  output logic         o_inval_valid,
  output set_t         o_inval_set,
  output way_t         o_inval_way,
  output victim_info_t o_inval_meta,
  output logic         o_err_valid,
  output err_rep_t     o_err,

  // Pass in P3, with the entry of its victim way (select passes) or of its own way (walker
  // passes): the line is valid and readable, its address, and its meta fields as corrected
  output logic         o_p3_valid,
  output stage3_t      o_p3,
  output logic         o_p3_victim_valid,
  output line_addr_t   o_p3_victim_addr,
  output victim_info_t o_p3_victim_info,
  output tag_t         o_p3_entry_tag
);

  // Stage registers
  logic                                           p1_valid_r;
  pass_t                                          p1_pass_r;
  logic                                           p2_valid_r;
  pass_t                                          p2_pass_r;
  logic                                           p2_install_ok_r;
  logic                                           p2_write_done_r;
  logic                                           p3_valid_r;
  stage3_t                                        p3_r;
  tag_t         [   NUM_WAYS-1:0]                 p3_tags_r;
  tag_record_t  [   NUM_WAYS-1:0]                 p3_record_r;
  way_mask_t                                      p3_line_ok_r;
  way_mask_t                                      p3_fail_r;
  logic         [   NUM_WAYS-1:0][SYNDROME_W-1:0] p3_syndrome_r;

  // P1 signals. The tag RAMs and the hazard CAM take copies of the set of their own, kept
  // apart from p1_pass_r, so that the RAM address pins and row decoders do not load the
  // reservation compares, which decide the tag write enables late in P1.
  (* keep *)set_t                                           p1_tag_set_r;
  (* keep *)set_t                                           p1_cam_set_r;
  set_t                                           p1_set;
  logic                                           p1_lookup;
  way_mask_t                                      p1_alloc_ways;
  logic                                           p1_install_ok;
  logic                                           p1_way_busy;
  logic                                           p1_way_held;
  logic                                           p1_line_busy;
  logic                                           p1_write_done;
  way_mask_t                                      p1_write_ways;
  way_mask_t                                      p1_line_ways;
  slice_tag_t                                     p1_wentry;
  tag_record_t                                    p1_record;
  tag_meta_t                                      p1_meta;

  // P2 signals. The expected line and the pass's own way are registered at P1 apart from
  // p2_pass_r, so that the tag compare starts from flops of its own.
  (* keep *)tag_t                                           p2_expect_tag_r;
  (* keep *)logic                                           p2_expect_parity_r;
  (* keep *)set_t                                           p2_expect_src_r;
  way_mask_t                                      p2_own_way_r;
  set_t                                           p2_set;
  logic                                           p2_lookup;
  logic                                           p2_probe;
  tag_t         [   NUM_WAYS-1:0]                 p2_tag;
  tag_meta_t    [   NUM_WAYS-1:0]                 p2_meta;
  way_mask_t                                      p2_tag_err;
  way_mask_t                                      p2_fail;
  way_mask_t                                      p2_meta_err;
  logic         [   NUM_WAYS-1:0][SYNDROME_W-1:0] p2_syndrome;
  tag_record_t  [   NUM_WAYS-1:0]                 p2_record;
  tag_record_t  [   NUM_WAYS-1:0]                 p2_source;
  way_mask_t                                      p2_line_ok;
  way_mask_t                                      p2_home_match;
  way_mask_t                                      p2_probe_match;
  way_mask_t                                      p2_home_qual;
  way_mask_t                                      p2_probe_qual;
  way_mask_t                                      p2_hit_ways;
  way_mask_t                                      p2_err_ways;
  way_t                                           p2_hit_way;
  logic                                           p2_hit_any;
  way_t                                           p2_err_way;
  logic                                           p2_err_any;
  slice_state_t                                   p2_state;
  slice_state_t                                   p2_ram_state;
  sct_row_t                                       p2_sct;
  way_mask_t                                      p2_alloc_ways_r;
  way_mask_t                                      p2_cand;
  way_mask_t                                      p2_p3_excl;
  logic                                           p2_victim_found;
  way_t                                           p2_victim_way;
  repl_state_t                                    p2_victim_repl;
  logic                                           p2_victim_hit;
  logic                                           p2_own_err;
  logic                                           p2_state_fwd;
  logic                                           p2_sct_fwd;
  pressure_t                                      p2_src_p;
  pressure_t                                      p3_src_p;
  pressure_t    [      SCT_K-1:0]                 p3_dest_p;
  way_mask_t                                      p2_entry_sel;
  way_mask_t                                      p3_entry_sel_r;
  logic                                           p3_entry_line_ok;
  logic                                           p3_entry_valid;
  part_t                                          p3_entry_part;
  sct_row_t                                       p2_sct_ram;
  logic                                           cam_mshr_hit;
  mshr_idx_t                                      cam_mshr_idx;
  logic                                           cam_victim_hit;
  logic                                           cam_wbb_hit;
  logic                                           cam_replay_hit;
  logic                                           cam_retq_hit;
  logic                                           cam_hold_hit;
  logic                                           cam_older_p2;
  logic                                           cam_older_p3;
  logic                                           cam_way_resv;
  way_mask_t                                      cam_resv_ways;
  way_mask_t                                      cam_held_ways;

  // P3 signals
  set_t                                           p3_set;
  logic                                           p3_select;
  logic                                           p3_victim;
  tag_t                                           p3_entry_tag;
  tag_record_t                                    p3_entry_record;
  line_addr_t                                     p3_victim_addr;
  logic                                           report_busy;

  // Injection
  logic                                           inj_armed;
  logic                                           inj_applied_r;
  logic                                           inj_now;
  logic                                           inj_try_r;
  logic         [SLICE_TAG_W-1:0]                 inj_flip;
  way_t                                           inj_way;

  // Advance the stages; nothing stalls after P0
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

  // P1: tag access. Requests, probes, selects and the walker's reads read every way; installs,
  // invalidations, presets and the initialization walk write.
  assign p1_set = p1_pass_r.set;
  assign p1_lookup = p1_valid_r && ((p1_pass_r.kind inside {PASS_REQ, PASS_SELECT, PASS_PROBE}) ||
      (p1_pass_r.kind == PASS_WALK && p1_pass_r.wop inside {WOP_INSPECT, WOP_CLEAN}));
  assign p1_alloc_ways = i_alloc_ways[p1_pass_r.part];
  assign p1_install_ok = p1_alloc_ways[p1_pass_r.way];

  // A tag write that races a reservation, a walker hold or a line in flight is skipped
  always_comb begin
    p1_write_done = 1'b1;
    if (p1_pass_r.kind == PASS_INVAL) p1_write_done = !p1_way_busy && !p1_way_held;
    if (p1_pass_r.kind == PASS_WALK) p1_write_done = !p1_way_busy && !p1_line_busy;
  end

  // Pick the ways written: the pass's own way, or every way for the initialization walk. The
  // ways do not wait for the hazard CAM, whose decision gates the write enables last.
  always_comb begin
    p1_write_ways = '0;
    if (p1_valid_r) begin
      unique case (p1_pass_r.kind)
        PASS_INSTALL, PASS_INVAL: p1_write_ways[p1_pass_r.way] = 1'b1;
        PASS_INIT:                p1_write_ways = '1;
        PASS_WALK: begin
          if (p1_pass_r.wop inside {WOP_INVAL, WOP_PRESET}) p1_write_ways[p1_pass_r.way] = 1'b1;
        end
        default:                  ;
      endcase
    end
  end

  // Build the entry of an installed or preset line. A way takes it where its bit of
  // p1_line_ways is set and an invalid entry otherwise, so an install into a way outside the
  // mask is rejected by that way's own mask bit, without a way multiplexer before the data.
  always_comb begin
    p1_meta       = '0;
    p1_meta.valid = 1'b1;
    p1_meta.part  = p1_pass_r.part;
    p1_line_ways  = '0;
    if (p1_pass_r.kind == PASS_INSTALL) begin
      p1_meta.retained = p1_pass_r.retq;
      p1_meta.src_set  = p1_pass_r.retq ? addr_set(p1_pass_r.addr) : '0;
      p1_line_ways     = p1_alloc_ways;
    end else if (p1_pass_r.kind == PASS_WALK && p1_pass_r.wop == WOP_PRESET) begin
      p1_line_ways = '1;
    end
    p1_wentry = tag_encode(addr_tag(p1_pass_r.addr), p1_meta);
    p1_record = '{retained: p1_meta.retained, src_set: p1_meta.src_set};
  end

  // Flip the armed bits of the next entry written, once per arming. The initialization walk
  // writes every way, and only way 0 takes the flip. The flip does not wait for the write
  // decision of the hazard CAM, because it lands only in a way that is written.
  assign inj_armed = i_inj_arm && !inj_applied_r;
  assign inj_now   = inj_armed && (p1_write_ways != '0) && p1_write_done;
  assign inj_way   = (p1_pass_r.kind == PASS_INIT) ? '0 : p1_pass_r.way;

  assign inj_flip  = i_inj_flip & {SLICE_TAG_W{inj_armed}};

  // Report the flip in the cycle after the write, from flops. The write decision comes late
  // from the hazard CAM, and the report's flop sits at the slice's pin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_try_r <= 1'b0;
    end else begin
      inj_try_r <= inj_armed && (p1_write_ways != '0);
    end
  end

  assign o_inj_done = inj_try_r && p2_write_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_applied_r <= 1'b0;
    end else if (inj_now) begin
      inj_applied_r <= 1'b1;
    end else if (!i_inj_arm) begin
      inj_applied_r <= 1'b0;
    end
  end

  pt_tag_array u_tag_array (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_read         (p1_lookup),
    .i_write_ways   (p1_write_ways),
    .i_write_go     (p1_write_done),
    .i_set          (p1_tag_set_r),
    .i_line_ways    (p1_line_ways),
    .i_wentry       (p1_wentry),
    .i_wrecord      (p1_record),
    .i_flip         (inj_flip),
    .i_flip_way     (inj_way),
    .i_expect_tag   (p2_expect_tag_r),
    .i_expect_parity(p2_expect_parity_r),
    .i_expect_src   (p2_expect_src_r),
    .o_home_match   (p2_home_match),
    .o_probe_match  (p2_probe_match),
    .o_tag          (p2_tag),
    .o_meta         (p2_meta),
    .o_tag_err      (p2_tag_err),
    .o_meta_err     (p2_meta_err),
    .o_syndrome     (p2_syndrome),
    .o_record       (p2_record)
  );

  // Write both arrays on every pass in P3. A pass that changes nothing gives its own view as
  // write data, and that view equals the RAM word, so the late decision drives only the data.
  pt_state_array u_state_array (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_read     (p1_valid_r),
    .i_rset     (p1_set),
    .i_write    (p3_valid_r),
    .i_wset     (p3_set),
    .i_wstate   (i_state_wdata),
    .o_state    (p2_state),
    .o_ram_state(p2_ram_state)
  );

  pt_slice_sct u_sct (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_read   (p1_valid_r),
    .i_rset   (p1_pass_r.sct_set),
    .i_write  (p3_valid_r),
    .i_wset   (i_sct_wset),
    .i_wrow   (i_sct_wrow),
    .o_row    (p2_sct),
    .o_ram_row(p2_sct_ram)
  );

  // P1: hazard CAM against entries and older passes
  assign p3_set    = p3_r.pass.set;
  assign p3_select = p3_valid_r && p3_r.pass.kind == PASS_SELECT;
  assign p3_victim = p3_select && p3_r.victim_found && o_p3_victim_valid;

  pt_hazard_cam u_hazard_cam (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_addr             (p1_pass_r.addr),
    .i_set              (p1_cam_set_r),
    .i_way              (p1_pass_r.way),
    .i_from_replay      (p1_pass_r.from_replay),
    .i_mshr_valid       (i_mshr_valid),
    .i_mshr_addr        (i_mshr_addr),
    .i_resv_valid       (i_resv_valid),
    .i_resv_set         (i_resv_set),
    .i_resv_way         (i_resv_way),
    .i_victim_valid     (i_victim_valid),
    .i_victim_addr      (i_victim_addr),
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
    .i_p3_select        (p3_select && p3_r.victim_found),
    .i_p3_select_set    (p3_set),
    .i_p3_select_way    (p3_r.victim_way),
    .i_p3_victim        (p3_victim),
    .i_p3_victim_addr   (p3_victim_addr),
    .i_p2_install       (p2_valid_r && p2_pass_r.kind == PASS_INSTALL),
    .i_p2_install_set   (p2_pass_r.set),
    .i_p2_install_way   (p2_pass_r.way),
    .i_p3_install       (p3_valid_r && p3_r.pass.kind == PASS_INSTALL),
    .i_p3_install_set   (p3_set),
    .i_p3_install_way   (p3_r.pass.way),
    .o_way_busy         (p1_way_busy),
    .o_way_held         (p1_way_held),
    .o_line_busy        (p1_line_busy),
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

  always_ff @(posedge i_clk) begin
    p1_pass_r       <= i_pass;
    p1_tag_set_r    <= i_pass.set;
    p1_cam_set_r    <= i_pass.set;
    p2_pass_r       <= p1_pass_r;
    p2_install_ok_r <= p1_install_ok;
    p2_alloc_ways_r <= p1_alloc_ways;
    p2_write_done_r <= p1_write_done;
  end

  // Form the expected line and the one-hot own way a stage early
  always_ff @(posedge i_clk) begin
    p2_expect_tag_r             <= addr_tag(p1_pass_r.addr);
    p2_expect_parity_r          <= ^addr_tag(p1_pass_r.addr);
    p2_expect_src_r             <= addr_set(p1_pass_r.addr);
    p2_own_way_r                <= '0;
    p2_own_way_r[p1_pass_r.way] <= 1'b1;
  end

  // P2: hit, tag errors and victim choice
  assign p2_set = p2_pass_r.set;
  assign p2_probe = p2_valid_r && p2_pass_r.kind == PASS_PROBE;
  assign p2_lookup = p2_valid_r && ((p2_pass_r.kind inside {PASS_REQ, PASS_SELECT, PASS_PROBE}) ||
      (p2_pass_r.kind == PASS_WALK && p2_pass_r.wop inside {WOP_INSPECT, WOP_CLEAN}));

  // A probe does not hit a way whose data has left for a pending install, including the way
  // the select pass in P3 has just chosen
  always_comb begin
    p2_p3_excl = '0;
    if (p3_select && p3_r.victim_found && p3_set == p2_set) p2_p3_excl[p3_r.victim_way] = 1'b1;
  end

  // A request hits a home way that is not retained; a probe hits a retained way of the
  // destination that holds the home set's line, unless it is held or just chosen. The tag
  // array matches both from the tag RAM, and the qualifiers come from flops and the CAM, so
  // the hit takes one AND-OR level after the matches.
  always_comb begin
    p2_home_qual  = {NUM_WAYS{!p2_probe}};
    p2_probe_qual = {NUM_WAYS{p2_probe}} & ~cam_held_ways & ~p2_p3_excl;
    p2_hit_ways   = (p2_home_match & p2_home_qual) | (p2_probe_match & p2_probe_qual);
  end

  // A failing way that is reserved or held is left to its select or walker, which report it
  // once and remove it, so only the others raise an invalidation
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      p2_line_ok[w]  = p2_meta[w].valid && !p2_tag_err[w] && !p2_meta_err[w];
      p2_fail[w]     = (p2_tag_err[w] && p2_meta[w].valid) || p2_meta_err[w];
      p2_err_ways[w] = p2_fail[w] && !cam_resv_ways[w];
    end
  end

  // Encode the hit way without priority, because at most one way hits
  always_comb begin
    p2_hit_way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (p2_hit_ways[w]) p2_hit_way |= way_t'(w);
    end
    p2_hit_any = |p2_hit_ways;
  end

  pt_find_first #(
    .N(NUM_WAYS)
  ) u_err_way (
    .i_bits (p2_err_ways),
    .o_index(p2_err_way),
    .o_any  (p2_err_any)
  );

  // Choose among the ways allowed at P1, as if a mask write came a cycle later, because the
  // install pass checks its way against the mask again. The select interlock keeps every other
  // pass on this set out of P2 and P3, so the victim comes from the RAM word alone and no older
  // choice is pending. The valid bits come from the state RAM, which holds them exactly.
  assign p2_cand = p2_alloc_ways_r & ~cam_resv_ways;

  pt_repl_select u_repl_select (
    .i_plru (i_cfg.policy_plru),
    .i_valid(p2_ram_state.valid),
    .i_cand (p2_cand),
    .i_state(p2_ram_state.repl),
    .o_found(p2_victim_found),
    .o_way  (p2_victim_way),
    .o_state(p2_victim_repl)
  );

  // Compare with the victim that the select pass in P3 has just chosen
  assign p2_victim_hit = p3_victim && (p3_victim_addr == p2_pass_r.addr);

  // Pressure reads, with the updates from P3 forwarded
  pt_slice_pressure_view u_pressure_view (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_p1_set    (p1_set),
    .i_p2_set    (p2_set),
    .i_p2_sct_ram(p2_sct_ram),
    .o_prs_set   (o_prs_set),
    .i_src_prs   (i_prs[0]),
    .i_upd_valid (i_upd_valid),
    .i_upd_set   (i_upd_set),
    .i_upd_up    (i_upd_up),
    .o_p2_src_p  (p2_src_p),
    .i_p3_src_p  (p3_r.src_p),
    .i_p3_dest_p (p3_r.dest_p),
    .o_p3_src_p  (p3_src_p),
    .o_p3_dest_p (p3_dest_p)
  );

  // Take the state and SCT row of the pass now in P3 when it works on the same set or row.
  // Its write data is its own view when it writes nothing, and that view is also what the
  // RAM gave this pass, so the select needs no late write enable.
  assign p2_state_fwd = p3_valid_r && (p3_set == p2_set);
  assign p2_sct_fwd   = p3_valid_r && (p3_r.pass.sct_set == p2_pass_r.sct_set);

  // Register for P3
  always_ff @(posedge i_clk) begin
    p3_r.pass         <= p2_pass_r;
    p3_r.hit          <= (p2_lookup || p2_probe) && p2_hit_any;
    p3_r.hit_way      <= p2_hit_way;
    p3_r.victim_found <= p2_victim_found;
    p3_r.victim_way   <= p2_victim_way;
    p3_r.victim_repl  <= p2_victim_repl;
    p3_r.state        <= p2_state_fwd ? i_state_wdata : p2_state;
    p3_r.sct          <= p2_sct_fwd ? i_sct_wrow : p2_sct;
    p3_r.src_p        <= p2_src_p;
    for (int k = 0; k < SCT_K; k++) p3_r.dest_p[k] <= i_prs[k+1];
    p3_r.mshr_hit   <= cam_mshr_hit;
    p3_r.mshr_idx   <= cam_mshr_idx;
    p3_r.mshr_live  <= i_mshr_valid[cam_mshr_idx];
    p3_r.victim_hit <= cam_victim_hit || p2_victim_hit;
    p3_r.wbb_hit    <= cam_wbb_hit;
    p3_r.replay_hit <= cam_replay_hit;
    p3_r.retq_hit   <= cam_retq_hit;
    p3_r.hold_hit   <= cam_hold_hit;
    p3_r.older_p2   <= cam_older_p2;
    p3_r.older_p3   <= cam_older_p3;
    p3_r.install_ok <= p2_install_ok_r;
    p3_r.inval_done <= p2_write_done_r;
    p3_r.way_resv   <= cam_way_resv;
    p3_r.entry_err  <= p2_own_err;
    p3_r.part_empty <= p2_alloc_ways_r == '0;
    p3_tags_r       <= p2_tag;
    p3_record_r     <= p2_source;
    p3_line_ok_r    <= p2_line_ok;
    p3_fail_r       <= p2_fail;
    p3_syndrome_r   <= p2_syndrome;
    p3_entry_sel_r  <= p2_entry_sel;
  end

  // Take each way's source from its corrected meta code. The record stands in only where the
  // code is uncorrectable, because the record carries no code of its own.
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      p2_source[w] = p2_meta_err[w] ? p2_record[w] : '{
          retained: p2_meta[w].retained,
          src_set: p2_meta[w].src_set
      };
    end
  end

  // Select the entry for P3 one-hot at P2: the victim way of a select pass, the pass's own
  // way otherwise. The decision stage then reads the entry through one AND-OR level.
  always_comb begin
    p2_entry_sel = p2_own_way_r;
    if (p2_pass_r.kind == PASS_SELECT) begin
      p2_entry_sel                = '0;
      p2_entry_sel[p2_victim_way] = 1'b1;
    end
  end

  // The entry's valid bit and partition come from the state RAM and its source from the meta
  // code or, where that is uncorrectable, the record, so a tag error leaves both intact
  always_comb begin
    p3_entry_tag     = '0;
    p3_entry_record  = '0;
    p3_entry_line_ok = 1'b0;
    p3_entry_valid   = 1'b0;
    p3_entry_part    = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (p3_entry_sel_r[w]) begin
        p3_entry_tag |= p3_tags_r[w];
        p3_entry_record |= p3_record_r[w];
        p3_entry_line_ok |= p3_line_ok_r[w];
        p3_entry_valid |= p3_r.state.valid[w];
        p3_entry_part |= p3_r.state.part[w];
      end
    end
  end

  assign p3_victim_addr = {
    p3_entry_tag, p3_entry_record.retained ? p3_entry_record.src_set : p3_set
  };

  // Show P3 with its pressures after the updates made at P3 since they were read
  always_comb begin
    o_p3        = p3_r;
    o_p3.src_p  = p3_src_p;
    o_p3.dest_p = p3_dest_p;
  end

  assign o_upd_base = p3_src_p;

  assign o_p3_valid = p3_valid_r;
  assign o_p3_victim_valid = p3_entry_line_ok;
  assign o_p3_victim_addr = p3_victim_addr;
  assign o_p3_victim_info.valid = p3_entry_valid;
  assign o_p3_victim_info.retained = p3_entry_valid && p3_entry_record.retained;
  assign o_p3_victim_info.src_set = p3_entry_record.src_set;
  assign o_p3_victim_info.part = p3_entry_part;
  assign o_p3_entry_tag = p3_entry_tag;

  // A walker inspection answers for the failing way it holds, which no other pass reports
  assign p2_own_err = p2_valid_r && p2_pass_r.kind == PASS_WALK && p2_pass_r.wop == WOP_INSPECT &&
      |(p2_fail & p2_own_way_r);

  // Tag-error invalidations and their reports
  pt_slice_tag_report u_tag_report (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_hold_valid  (i_hold_valid),
    .i_p1_inval    (p1_valid_r && p1_pass_r.kind == PASS_INVAL),
    .i_p1_set      (p1_set),
    .i_p2_lookup   (p2_lookup),
    .i_p2_err_any  (p2_err_any),
    .i_p2_set      (p2_set),
    .i_p2_err_way  (p2_err_way),
    .i_p3_valid    (p3_valid_r),
    .i_p3          (p3_r),
    .i_p3_tags     (p3_tags_r),
    .i_p3_record   (p3_record_r),
    .i_p3_fail     (p3_fail_r),
    .i_p3_syndrome (p3_syndrome_r),
    .i_p3_entry_sel(p3_entry_sel_r),
    .i_p3_entry_tag(p3_entry_tag),
    .o_inval_valid (o_inval_valid),
    .o_inval_set   (o_inval_set),
    .o_inval_way   (o_inval_way),
    .o_inval_meta  (o_inval_meta),
    .o_err_valid   (o_err_valid),
    .o_err         (o_err),
    .o_busy        (report_busy)
  );

  // Pipeline view
  assign o_p1_valid = p1_valid_r;
  assign o_p1_set = p1_set;
  assign o_p2_valid = p2_valid_r;
  assign o_p2_set = p2_set;
  assign o_new_in_flight = 2'(p1_valid_r && p1_pass_r.kind == PASS_REQ && !p1_pass_r.from_replay) +
      2'(p2_valid_r && p2_pass_r.kind == PASS_REQ && !p2_pass_r.from_replay) +
      2'(p3_valid_r && p3_r.pass.kind == PASS_REQ && !p3_r.pass.from_replay);
  assign o_busy = p1_valid_r || p2_valid_r || p3_valid_r || o_inval_valid || report_busy;

`ifndef SYNTHESIS
  // The injection is reported exactly in the cycle after its flip was written
  a_inj_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> o_inj_done == $past(inj_now));

  // The copies of the set follow the pass
  a_set_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_valid_r |-> (p1_tag_set_r == p1_set) && (p1_cam_set_r == p1_set));

  // The expected line follows the pass, and the matches agree with the checked entries. A pass
  // that needs no address or way leaves the field unknown in four-state runs, so only known
  // fields are compared.
  a_expect_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r |-> ($isunknown(p2_pass_r.addr) ||
      ((p2_expect_tag_r == addr_tag(p2_pass_r.addr)) &&
       (p2_expect_parity_r == ^addr_tag(p2_pass_r.addr)) &&
       (p2_expect_src_r == addr_set(p2_pass_r.addr)))) &&
      ($isunknown(p2_pass_r.way) || (p2_own_way_r == (way_mask_t'(1) << p2_pass_r.way))));

  way_mask_t home_checked;
  way_mask_t probe_checked;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      home_checked[w] = p2_line_ok[w] && !p2_meta[w].retained &&
          (p2_tag[w] == addr_tag(p2_pass_r.addr));
      probe_checked[w] = p2_line_ok[w] && p2_meta[w].retained &&
          (p2_meta[w].src_set == addr_set(p2_pass_r.addr)) &&
          (p2_tag[w] == addr_tag(p2_pass_r.addr));
    end
  end

  a_matches_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_lookup || p2_probe) && !$isunknown(p2_pass_r.addr) |-> (p2_home_match == home_checked) &&
      (p2_probe_match == probe_checked));

  // At most one way hits in a set
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (p2_lookup || p2_probe) |-> $onehot0(
      p2_hit_ways
  ));

  // An install writes only a way of the mask that is not locked
  a_install_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p1_valid_r && p1_pass_r.kind == PASS_INSTALL && p1_line_ways[p1_pass_r.way]) |->
      (i_cfg.part_mask[p1_pass_r.part][p1_pass_r.way] &&
       !i_cfg.lock_mask[p1_pass_r.way]));

  // A select pass sees no state write that the RAM word lacks
  a_select_unforwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && p2_pass_r.kind == PASS_SELECT) |->
      ((p2_state == p2_ram_state) && !(i_state_write && p3_set == p2_set)));

  // A chosen victim is a candidate
  a_victim_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && p2_pass_r.kind == PASS_SELECT && p2_victim_found) |-> p2_cand[p2_victim_way]);

  // A pass in P3 writes its own SCT row, gives its own view as write data when it writes
  // nothing, and a younger pass of the same set or row read the same view
  a_sct_wset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r |-> i_sct_wset == p3_r.pass.sct_set);

  a_state_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && !i_state_write |-> i_state_wdata == p3_r.state);

  a_sct_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && !i_sct_write |-> i_sct_wrow == p3_r.sct);

  a_state_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_state_fwd && !i_state_write |-> p2_state == p3_r.state);

  a_sct_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_sct_fwd && !i_sct_write |-> p2_sct == p3_r.sct);

  // Keep the last word written to every set and row since reset. Every pass in P3 writes
  // both arrays, so the shadows follow the RAMs word for word.
  slice_state_t                state_shadow [NUM_SETS];
  sct_row_t                    sct_shadow   [NUM_SETS];
  logic         [NUM_SETS-1:0] state_known;
  logic         [NUM_SETS-1:0] sct_known;
  logic                        state_p3_now;
  logic                        sct_p3_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_known <= '0;
      sct_known   <= '0;
    end else if (p3_valid_r) begin
      state_shadow[p3_set]   <= i_state_wdata;
      state_known[p3_set]    <= 1'b1;
      sct_shadow[i_sct_wset] <= i_sct_wrow;
      sct_known[i_sct_wset]  <= 1'b1;
    end
  end

  assign state_p3_now = p3_valid_r && (p3_set == p2_set);
  assign sct_p3_now   = p3_valid_r && (i_sct_wset == p2_pass_r.sct_set);

  // A pass in P2 hands to P3 the last write to its set and row, the one made now included
  a_state_p2_latest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && (state_known[p2_set] || state_p3_now) |->
      (p2_state_fwd ? i_state_wdata : p2_state) ===
      (state_p3_now ? i_state_wdata : state_shadow[p2_set]));

  a_sct_p2_latest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && (sct_known[p2_pass_r.sct_set] || sct_p3_now) |->
      (p2_sct_fwd ? i_sct_wrow : p2_sct) ===
      (sct_p3_now ? i_sct_wrow : sct_shadow[p2_pass_r.sct_set]));

  // A pass in P3 decides on the last write before its own
  a_state_latest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && state_known[p3_set] |-> p3_r.state === state_shadow[p3_set]);

  a_sct_latest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && sct_known[p3_r.pass.sct_set] |->
      p3_r.sct === sct_shadow[p3_r.pass.sct_set]);

  // A pass that writes nothing leaves the words as they were
  a_state_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && !i_state_write && state_known[p3_set] |->
      i_state_wdata === state_shadow[p3_set]);

  a_sct_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && !i_sct_write && sct_known[i_sct_wset] |->
      i_sct_wrow === sct_shadow[i_sct_wset]);

  // A select has no other pass of its set behind it in P2 and P3, and an MSHR select and
  // the initialization walk work on their own SCT row
  a_select_p1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_valid_r && p1_pass_r.kind == PASS_SELECT |->
      !(p2_valid_r && p2_set == p1_set) && !(p3_valid_r && p3_set == p1_set));

  a_select_p2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_pass_r.kind == PASS_SELECT |-> !(p3_valid_r && p3_set == p2_set));

  a_own_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_valid_r && ((p1_pass_r.kind == PASS_SELECT && !p1_pass_r.retq) ||
      p1_pass_r.kind == PASS_INIT) |-> p1_pass_r.sct_set == p1_set);

  // An MSHR select reads the pressures of the destinations in its own view of the row
  logic dest_same;

  always_comb begin
    sct_row_t view;
    view      = p2_sct_fwd ? i_sct_wrow : p2_sct;
    dest_same = 1'b1;
    for (int k = 0; k < SCT_K; k++) begin
      if (o_prs_set[k+1] != view[k].dest) dest_same = 1'b0;
    end
  end

  a_dest_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_pass_r.kind == PASS_SELECT && !p2_pass_r.retq |-> dest_same);

  // The entry is the victim of a select pass, the pass's own way otherwise
  a_entry_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p3_valid_r |-> $onehot(
      p3_entry_sel_r
  ) && p3_entry_sel_r[(p3_r.pass.kind==PASS_SELECT)?p3_r.victim_way : p3_r.pass.way]);

  // The pending update is taken from the pass in P3, whose set it updates
  a_pend_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> p3_valid_r && (i_upd_set == p3_set));

  // The state RAM's valid bits agree with the tags of every lookup, except on tag errors
  a_valid_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p3_valid_r && p3_r.pass.kind inside {PASS_REQ, PASS_SELECT, PASS_PROBE}) |->
      ((p3_line_ok_r & ~p3_r.state.valid) == '0));

  // A raised invalidation is in P1 in the next cycle, beside its carried entry
  a_inval_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inval_valid |=> p1_valid_r && p1_pass_r.kind == PASS_INVAL &&
      p1_set == $past(o_inval_set) && p1_pass_r.way == $past(o_inval_way));

  // A victim whose tag check failed is never shown as a line to read out or forward
  a_failed_victim_hidden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_select && p3_fail_r[p3_r.victim_way] |-> !o_p3_victim_valid);

  // Walker passes carry a hold index
  a_hold_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && p3_r.pass.kind == PASS_WALK |-> p3_r.pass.hold < WALK_HOLD_W'(WALK_HOLDS));

  // Count the writes of every tag entry. Each report names the generation of the entry that
  // its pass found failing, and no generation is reported twice.
  int unsigned entry_gen   [NUM_SETS][NUM_WAYS];
  int unsigned reported_gen[NUM_SETS][NUM_WAYS];
  int unsigned p2_gen_r    [NUM_WAYS];
  int unsigned p3_gen_r    [NUM_WAYS];
  int unsigned inval_gen_r [3];
  int unsigned hold_gen_r  [WALK_HOLDS];
  int unsigned report_gen;
  int unsigned p4_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_SETS; e++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          entry_gen[e][w]    <= 0;
          reported_gen[e][w] <= 0;
        end
      end
    end else begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (p1_write_ways[w] && p1_write_done) begin
          entry_gen[p1_tag_set_r][w] <= entry_gen[p1_tag_set_r][w] + 1;
        end
      end
      if (o_err_valid) reported_gen[o_err.set][o_err.way] <= p4_gen_r + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      p2_gen_r[w] <= entry_gen[p1_tag_set_r][w];
      p3_gen_r[w] <= p2_gen_r[w];
    end
    inval_gen_r[0] <= p3_gen_r[o_inval_way];
    inval_gen_r[1] <= inval_gen_r[0];
    inval_gen_r[2] <= inval_gen_r[1];
    for (int h = 0; h < WALK_HOLDS; h++) begin
      if (u_tag_report.walk_inspect_p3 && p3_r.pass.hold == WALK_HOLD_W'(h)) begin
        hold_gen_r[h] <= p3_gen_r[p3_r.pass.way];
      end
    end
    p4_gen_r <= report_gen;
  end

  always_comb begin
    if (u_tag_report.report_inval) begin
      report_gen = inval_gen_r[2];
    end else if (u_tag_report.report_walk) begin
      report_gen = hold_gen_r[p3_r.pass.hold];
    end else begin
      report_gen = p3_gen_r[p3_r.victim_way];
    end
  end

  a_report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid |-> reported_gen[o_err.set][o_err.way] != p4_gen_r + 1);
`endif

endmodule
