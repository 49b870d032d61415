// Slice lookup stages P1 and P2

module pt_slice_lookup
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  // Lookups use the masks, the lock, the CAR window and the policy only
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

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

  // WBB and replay-queue entries
  input logic       [     NUM_WBB-1:0] i_wbb_valid,
  input line_addr_t [     NUM_WBB-1:0] i_wbb_addr,
  input logic       [REPLAY_DEPTH-1:0] i_replay_valid,
  input line_addr_t [REPLAY_DEPTH-1:0] i_replay_addr,

  // State write from P3
  input logic       i_state_write,
  input set_state_t i_state_wdata,

  // Pipeline view for the arbiter
  output logic       o_p1_valid,
  output set_t       o_p1_set,
  output logic       o_p2_valid,
  output set_t       o_p2_set,
  output logic [1:0] o_new_in_flight,
  output logic       o_busy,

  // Tag invalidation request, taken by the arbiter in the next cycle
  output logic o_inval_valid,
  output set_t o_inval_set,
  output way_t o_inval_way,
  output logic o_inval_was_valid,

  // Pass in P3
  output logic       o_p3_valid,
  output stage3_t    o_p3,
  output logic       o_p3_victim_valid,
  output line_addr_t o_p3_victim_addr
);

  // Stage registers
  logic                       p1_valid_r;
  pass_t                      p1_pass_r;
  logic                       p2_valid_r;
  pass_t                      p2_pass_r;
  logic                       p2_install_ok_r;
  logic                       p2_inval_done_r;
  logic                       p3_valid_r;
  stage3_t                    p3_r;
  tag_t        [NUM_WAYS-1:0] p3_tags_r;
  way_mask_t                  p3_way_ok_r;

  // P1 signals
  set_t                       p1_set;
  logic                       p1_lookup;
  way_mask_t                  p1_alloc_ways;
  logic                       p1_install_ok;
  logic                       p1_way_busy;
  way_mask_t                  p1_write_ways;
  slice_tag_t                 p1_wentry;
  tag_meta_t                  p1_meta;

  // P2 signals
  set_t                       p2_set;
  logic                       p2_lookup;
  tag_t        [NUM_WAYS-1:0] p2_tag;
  tag_meta_t   [NUM_WAYS-1:0] p2_meta;
  way_mask_t                  p2_raw_valid;
  way_mask_t                  p2_tag_err;
  way_mask_t                  p2_meta_err;
  way_mask_t                  p2_way_ok;
  way_mask_t                  p2_hit_ways;
  way_mask_t                  p2_err_ways;
  way_t                       p2_hit_way;
  way_t                       p2_err_way;
  set_state_t                 p2_state;
  set_state_t                 p2_ram_state;
  way_mask_t                  p2_alloc_ways_r;
  way_mask_t                  p2_cand;
  logic                       p2_victim_found;
  way_t                       p2_victim_way;
  repl_state_t                p2_victim_repl;
  logic                       p2_victim_hit;
  logic                       p2_inval_blocked;
  way_mask_t                  inval_raw_valid_r;
  logic                       cam_mshr_hit;
  mshr_idx_t                  cam_mshr_idx;
  logic                       cam_victim_hit;
  logic                       cam_wbb_hit;
  logic                       cam_replay_hit;
  logic                       cam_older_p2;
  logic                       cam_older_p3;
  way_mask_t                  cam_resv_ways;
  // CAR window compare, split over P1 and P2
  line_addr_t                 car_end_r;
  logic                       p2_car_above_r;


  // P3 signals
  set_t                       p3_set;
  logic                       p3_select;
  logic                       p3_victim;
  logic                       p3_victim_valid;
  line_addr_t                 p3_victim_addr;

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

  // P1: tag access
  assign p1_set = addr_set(p1_pass_r.addr);
  assign p1_lookup = p1_valid_r && (p1_pass_r.kind inside {PASS_REQ, PASS_SELECT});
  assign p1_alloc_ways = alloc_ways(
      i_cfg.part_mask[p1_pass_r.part], i_cfg.car_live, i_cfg.lock_mask
  );
  assign p1_install_ok = p1_alloc_ways[p1_pass_r.way];

  // Write an installed line, or an invalid entry for init, rejection and tag errors
  always_comb begin
    p1_meta       = '0;
    p1_write_ways = '0;
    p1_wentry     = tag_encode('0, '0);
    if (p1_valid_r) begin
      unique case (p1_pass_r.kind)
        PASS_INSTALL: begin
          p1_write_ways[p1_pass_r.way] = 1'b1;
          if (p1_install_ok) begin
            p1_meta.valid = 1'b1;
            p1_meta.part  = p1_pass_r.part;
            p1_wentry     = tag_encode(addr_tag(p1_pass_r.addr), p1_meta);
          end
        end
        PASS_INIT: p1_write_ways = '1;
        PASS_INVAL: begin
          if (!p1_way_busy) p1_write_ways[p1_pass_r.way] = 1'b1;
        end
        default:   ;
      endcase
    end
  end

  pt_tag_array u_tag_array (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_read      (p1_lookup),
    .i_write_ways(p1_write_ways),
    .i_set       (p1_set),
    .i_wentry    (p1_wentry),
    .o_tag       (p2_tag),
    .o_meta      (p2_meta),
    .o_raw_valid (p2_raw_valid),
    .o_tag_err   (p2_tag_err),
    .o_meta_err  (p2_meta_err)
  );

  pt_state_array u_state_array (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_read     (p1_valid_r),
    .i_rset     (p1_set),
    .i_write    (i_state_write),
    .i_wset     (p3_set),
    .i_wstate   (i_state_wdata),
    .o_state    (p2_state),
    .o_ram_state(p2_ram_state)
  );

  // P1: hazard CAM against entries and older passes
  assign p3_set          = addr_set(p3_r.pass.addr);
  assign p3_select       = p3_valid_r && p3_r.pass.kind == PASS_SELECT;
  assign p3_victim_valid = p3_way_ok_r[p3_r.victim_way];
  assign p3_victim_addr  = {p3_tags_r[p3_r.victim_way], p3_set};
  assign p3_victim       = p3_select && p3_r.victim_found && p3_victim_valid;

  pt_hazard_cam u_hazard_cam (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_addr           (p1_pass_r.addr),
    .i_way            (p1_pass_r.way),
    .i_from_replay    (p1_pass_r.from_replay),
    .i_mshr_valid     (i_mshr_valid),
    .i_mshr_addr      (i_mshr_addr),
    .i_resv_valid     (i_resv_valid),
    .i_resv_set       (i_resv_set),
    .i_resv_way       (i_resv_way),
    .i_victim_valid   (i_victim_valid),
    .i_victim_addr    (i_victim_addr),
    .i_wbb_valid      (i_wbb_valid),
    .i_wbb_addr       (i_wbb_addr),
    .i_replay_valid   (i_replay_valid),
    .i_replay_addr    (i_replay_addr),
    .i_p2_req         (p2_valid_r && p2_pass_r.kind == PASS_REQ),
    .i_p2_addr        (p2_pass_r.addr),
    .i_p3_req         (p3_valid_r && p3_r.pass.kind == PASS_REQ),
    .i_p3_addr        (p3_r.pass.addr),
    .i_p3_select      (p3_select && p3_r.victim_found),
    .i_p3_select_way  (p3_r.victim_way),
    .i_p3_victim      (p3_victim),
    .i_p3_victim_addr (p3_victim_addr),
    .i_p2_install     (p2_valid_r && p2_pass_r.kind == PASS_INSTALL),
    .i_p2_install_addr(p2_pass_r.addr),
    .i_p2_install_way (p2_pass_r.way),
    .i_p3_install     (p3_valid_r && p3_r.pass.kind == PASS_INSTALL),
    .i_p3_install_addr(p3_r.pass.addr),
    .i_p3_install_way (p3_r.pass.way),
    .o_way_busy       (p1_way_busy),
    .o_mshr_hit       (cam_mshr_hit),
    .o_mshr_idx       (cam_mshr_idx),
    .o_victim_hit     (cam_victim_hit),
    .o_wbb_hit        (cam_wbb_hit),
    .o_replay_hit     (cam_replay_hit),
    .o_older_p2       (cam_older_p2),
    .o_older_p3       (cam_older_p3),
    .o_resv_ways      (cam_resv_ways)
  );

  always_ff @(posedge i_clk) begin
    p1_pass_r       <= i_pass;
    p2_pass_r       <= p1_pass_r;
    p2_install_ok_r <= p1_install_ok;
    p2_alloc_ways_r <= p1_alloc_ways;
    p2_inval_done_r <= !p1_way_busy;
  end

  // Compare with the live CAR window: the base in P1, the end in P2. The end is registered
  // from the configuration, which changes only while the ports are quiet.
  always_ff @(posedge i_clk) begin
    car_end_r      <= addr_line(i_cfg.car_base) + addr_line(i_cfg.car_size);
    p2_car_above_r <= p1_pass_r.addr >= addr_line(i_cfg.car_base);
  end

  // P2: hit, tag errors and victim choice
  assign p2_set    = addr_set(p2_pass_r.addr);
  assign p2_lookup = p2_valid_r && (p2_pass_r.kind inside {PASS_REQ, PASS_SELECT});

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      p2_way_ok[w] = p2_meta[w].valid && !p2_tag_err[w] && !p2_meta_err[w];
      p2_hit_ways[w] = p2_way_ok[w] && !p2_meta[w].retained &&
          (p2_tag[w] == addr_tag(p2_pass_r.addr));
      p2_err_ways[w] = (p2_tag_err[w] && p2_meta[w].valid) || p2_meta_err[w];
    end
    p2_hit_way = '0;
    p2_err_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (p2_hit_ways[w]) p2_hit_way = way_t'(w);
      if (p2_err_ways[w]) p2_err_way = way_t'(w);
    end
  end

  // Choose among the ways allowed at P1, as if a mask write came a cycle later, because the
  // install pass checks its way against the mask again. The select interlock keeps every other
  // pass on this set out of P2 and P3, so the victim comes from the RAM word alone and no older
  // choice is pending.
  assign p2_cand = p2_alloc_ways_r & ~cam_resv_ways;

  pt_repl_select u_repl_select (
    .i_plru (i_cfg.policy_plru),
    .i_valid(p2_raw_valid),
    .i_cand (p2_cand),
    .i_state(p2_ram_state.repl),
    .o_found(p2_victim_found),
    .o_way  (p2_victim_way),
    .o_state(p2_victim_repl)
  );

  // Compare with the victim that the select pass in P3 has just chosen
  assign p2_victim_hit = p3_victim && (p3_victim_addr == p2_pass_r.addr);

  // Register for P3, taking the state written by the pass now in P3
  always_ff @(posedge i_clk) begin
    p3_r.pass         <= p2_pass_r;
    p3_r.hit          <= p2_lookup && (|p2_hit_ways);
    p3_r.hit_way      <= p2_hit_way;
    p3_r.victim_found <= p2_victim_found;
    p3_r.victim_way   <= p2_victim_way;
    p3_r.victim_repl  <= p2_victim_repl;
    p3_r.state        <= (i_state_write && p3_set == p2_set) ? i_state_wdata : p2_state;
    p3_r.mshr_hit     <= cam_mshr_hit;
    p3_r.mshr_idx     <= cam_mshr_idx;
    p3_r.mshr_live    <= i_mshr_valid[cam_mshr_idx];
    p3_r.victim_hit   <= cam_victim_hit || p2_victim_hit;
    p3_r.wbb_hit      <= cam_wbb_hit;
    p3_r.replay_hit   <= cam_replay_hit;
    p3_r.older_p2     <= cam_older_p2;
    p3_r.older_p3     <= cam_older_p3;
    p3_r.install_ok   <= p2_install_ok_r;
    p3_r.inval_done   <= p2_inval_done_r;
    p3_r.part_empty   <= p2_alloc_ways_r == '0;
    p3_r.in_car       <= i_cfg.car_live && p2_car_above_r && (p2_pass_r.addr < car_end_r);
    p3_tags_r         <= p2_tag;
    p3_way_ok_r       <= p2_way_ok;
  end

  assign o_p3 = p3_r;
  assign o_p3_victim_valid = p3_victim_valid;
  assign o_p3_victim_addr = p3_victim_addr;

  assign o_p3_valid = p3_valid_r;

  // Raise one invalidation for a way with a tag error, unless one for this set is already on
  // its way, because passes behind it still read the old entry
  assign p2_inval_blocked = (o_inval_valid && o_inval_set == p2_set) ||
      (p1_valid_r && p1_pass_r.kind == PASS_INVAL && p1_set == p2_set);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_inval_valid <= 1'b0;
    end else begin
      o_inval_valid <= p2_lookup && (|p2_err_ways) && !p2_inval_blocked;
    end
  end

  always_ff @(posedge i_clk) begin
    o_inval_set       <= p2_set;
    o_inval_way       <= p2_err_way;
    inval_raw_valid_r <= p2_raw_valid;
  end

  // Pick the way's valid bit after the register, since the error way is known late in P2
  assign o_inval_was_valid = inval_raw_valid_r[o_inval_way];

  // Pipeline view
  assign o_p1_valid = p1_valid_r;
  assign o_p1_set = p1_set;
  assign o_p2_valid = p2_valid_r;
  assign o_p2_set = p2_set;
  assign o_new_in_flight = 2'(p1_valid_r && p1_pass_r.kind == PASS_REQ && !p1_pass_r.from_replay) +
      2'(p2_valid_r && p2_pass_r.kind == PASS_REQ && !p2_pass_r.from_replay) +
      2'(p3_valid_r && p3_r.pass.kind == PASS_REQ && !p3_r.pass.from_replay);
  assign o_busy = p1_valid_r || p2_valid_r || p3_valid_r || o_inval_valid;

`ifndef SYNTHESIS
  // At most one way hits in a set
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_lookup |-> $onehot0(p2_hit_ways));

  // An install writes only a way of the mask that is not locked
  a_install_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p1_valid_r && p1_pass_r.kind == PASS_INSTALL && p1_wentry.meta.valid) |->
      (i_cfg.part_mask[p1_pass_r.part][p1_pass_r.way] &&
       !(i_cfg.car_live && i_cfg.lock_mask[p1_pass_r.way])));

  // A select pass sees no state write that the RAM word lacks
  a_select_unforwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && p2_pass_r.kind == PASS_SELECT) |->
      ((p2_state == p2_ram_state) && !(i_state_write && p3_set == p2_set)));

  // A chosen victim is a candidate
  a_victim_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && p2_pass_r.kind == PASS_SELECT && p2_victim_found) |-> p2_cand[p2_victim_way]);
`endif

endmodule
