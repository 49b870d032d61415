// Slice cover points

module pt_cover_slice
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic                      i_clk,
  input logic                      i_rst_n,
  input cfg_t                      i_cfg,
  input logic                      i_req_valid,
  input logic                      i_req_ready,
  input logic       [NUM_MSHR-1:0] i_mshr_valid,
  input logic                      i_probe_push,
  input logic       [         1:0] i_data_err_valid,
  input err_rep_t   [         1:0] i_data_err,
  input logic                      i_retq_pass_valid,
  input logic                      i_retq_pass_ready,
  input retq_pass_t                i_retq_pass
);

  localparam int unsigned LEVELS = WAY_W;
  localparam int unsigned SEGMENT_W = 2;

  // Decision arms of the slice controller at P3
  logic miss_refused;
  logic merge_wr_reads;
  logic replay_older_p2;
  logic replay_older_p3;
  logic victim_match;

  assign miss_refused = u_ctrl.miss && u_ctrl.mshr_ok && !u_ctrl.write &&
      u_mshr_file.num_targets[u_ctrl.i_p3.mshr_idx] == MSHR_TARGETS;
  assign merge_wr_reads = u_ctrl.merge_wr && u_mshr_file.num_targets[u_ctrl.i_p3.mshr_idx] != '0;
  assign replay_older_p2 = u_ctrl.replay && u_ctrl.i_p3.older_p2;
  assign replay_older_p3 = u_ctrl.replay && u_ctrl.i_p3.older_p3;
  assign victim_match = u_ctrl.replay && u_ctrl.i_p3.victim_hit;

  // Victim choice at P2 without an invalid candidate
  logic              select_p2;
  logic              choose;
  logic [LEVELS-1:0] plru_diverted;

  assign select_p2 = u_lookup.p2_valid_r && u_lookup.p2_pass_r.kind == PASS_SELECT &&
      u_lookup.u_repl_select.o_found && !u_lookup.u_repl_select.invalid_any;
  assign choose = select_p2 && !i_cfg.policy_plru;

  // Mark each tree level where the walk leaves the half that its bit points to
  always_comb begin
    int unsigned node;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      node = (1 << level) - 1 + 32'(u_lookup.u_repl_select.plru_way >> (WAY_W - level));
      plru_diverted[level] = u_lookup.u_repl_select.plru_bits[node] ?
          !u_lookup.u_repl_select.upper_has[node] : !u_lookup.u_repl_select.lower_has[node];
    end
  end

  // No-allocate requests by kind
  logic no_alloc;
  assign no_alloc = u_ctrl.alloc && !u_ctrl.allocating;

  // Pointer counts that reach zero, kept for two cycles
  logic [1:0] zero_valid_r;
  set_t [1:0] zero_set_r;
  set_t [1:0] zero_dest_r;
  logic       zero_now;
  set_t       zero_dest_now;
  logic       count_zero_pick;

  always_comb begin
    zero_now      = 1'b0;
    zero_dest_now = '0;
    if (u_ctrl.o_sct_write && !u_ctrl.retain) begin
      for (int k = 0; k < SCT_K; k++) begin
        if (u_ctrl.i_p3.sct[k].valid && !u_ctrl.o_sct_wrow[k].valid) begin
          zero_now      = 1'b1;
          zero_dest_now = u_ctrl.i_p3.sct[k].dest;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_valid_r <= '0;
    end else begin
      zero_valid_r <= {zero_valid_r[0], zero_now};
      zero_set_r   <= {zero_set_r[0], u_ctrl.o_sct_wset};
      zero_dest_r  <= {zero_dest_r[0], zero_dest_now};
    end
  end

  always_comb begin
    count_zero_pick = 1'b0;
    for (int d = 0; d < 2; d++) begin
      if (u_ctrl.retain && zero_valid_r[d] && zero_set_r[d] == u_ctrl.pass.sct_set &&
          zero_dest_r[d] == u_ctrl.i_decision.dest) begin
        count_zero_pick = 1'b1;
      end
    end
  end

  // Source set of the retention insert last handed to the pipeline
  set_t insert_src_r;
  logic third_set;

  always_ff @(posedge i_clk) begin
    if (i_retq_pass_valid && i_retq_pass_ready && i_retq_pass.kind == MOP_INSTALL) begin
      insert_src_r <= i_retq_pass.src_set;
    end
  end

  assign third_set = u_ctrl.install && u_ctrl.pass.retq && u_ctrl.pass.victim.valid &&
      u_ctrl.pass.victim.retained && u_ctrl.i_p3.state.dirty[u_ctrl.pass.way] &&
      u_ctrl.pass.victim.src_set != insert_src_r;

  // Entry and dirty bit of the line that a data error reports
  logic [1:0] error_retained_dirty;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    slice_tag_t   [      NUM_WAYS-1:0] entry;
    slice_state_t [(1<<SEGMENT_W)-1:0] state;
    set_t                              set;
    assign set = i_data_err[lane].set;
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      assign entry[w] = slice_tag_t'(u_lookup.u_tag_array.g_way[w].u_ram.g_flops.mem_r[set]);
    end
    for (genvar g = 0; g < (1 << SEGMENT_W); g++) begin : g_segment
      assign state[g] = slice_state_t'(
          u_lookup.u_state_array.g_segment[g].u_ram.g_flops.mem_r[set[SET_W-SEGMENT_W-1:0]]);
    end
    assign error_retained_dirty[lane] = i_data_err_valid[lane] &&
        i_data_err[lane].kind == ERR_DATA_UE && entry[i_data_err[lane].way].meta.retained &&
        state[set[SET_W-1-:SEGMENT_W]].dirty[i_data_err[lane].way];
  end

  // Queues and tables full
  c_mshr_all_valid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_mshr_valid);
  c_replay_full_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_replay_queue.o_count == REPLAY_DEPTH && i_req_valid && !i_req_ready);
  c_wbb_full_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_ctrl.retry && u_wbb.count_r == NUM_WBB);
  c_retq_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &u_retq.busy);

  // MSHR merges and replays
  c_read_merge_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) miss_refused);
  c_write_merge_reads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) merge_wr_reads);
  c_replay_older_p2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replay_older_p2);
  c_replay_older_p3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replay_older_p3);
  c_replay_victim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) victim_match);

  // Select and install outcomes
  c_install_rejected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_ctrl.o_mres_valid && u_ctrl.o_mres.kind == MRES_REJECTED);
  c_select_plru :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_ctrl.selected && i_cfg.policy_plru);
  c_select_srrip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_ctrl.selected && !i_cfg.policy_plru);
  c_srrip_age_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      choose && u_lookup.u_repl_select.rrpv_age == 2'd1);
  c_srrip_age_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      choose && u_lookup.u_repl_select.rrpv_age == 2'd2);
  c_srrip_age_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      choose && u_lookup.u_repl_select.rrpv_age == 2'd3);
  c_plru_divert_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_p2 && i_cfg.policy_plru && plru_diverted[0]);
  c_plru_divert_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_p2 && i_cfg.policy_plru && plru_diverted[1]);
  c_plru_divert_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_p2 && i_cfg.policy_plru && plru_diverted[2]);
  c_plru_divert_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_p2 && i_cfg.policy_plru && plru_diverted[3]);

  // No-allocate path by request kind
  c_noalloc_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      no_alloc && u_ctrl.pass.req_kind == REQ_READ);
  c_noalloc_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      no_alloc && u_ctrl.pass.req_kind == REQ_WRITE);
  c_noalloc_write_na :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      no_alloc && u_ctrl.pass.req_kind == REQ_WRITE_NA);
  c_noalloc_stash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      no_alloc && u_ctrl.pass.req_kind == REQ_STASH);

  // Set cooperation
  c_probe_serial :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_push && !i_cfg.probe_parallel);
  c_probe_parallel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_push && i_cfg.probe_parallel);
  c_retain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_ctrl.retain);
  c_forward_retained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_ctrl.fwd);

  // Corner cases of the requirements
  c_corner_count_zero_pick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count_zero_pick);
  c_corner_third_set_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) third_set);
  c_corner_double_error_retained_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |error_retained_dirty);

endmodule

bind pt_slice_core pt_cover_slice u_cover (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_cfg            (i_cfg),
  .i_req_valid      (i_req_valid),
  .i_req_ready      (o_req_pop),
  .i_mshr_valid     (mshr_valid),
  .i_probe_push     (probe_push),
  .i_data_err_valid (data_err_valid),
  .i_data_err       (data_err),
  .i_retq_pass_valid(retq_pass_valid),
  .i_retq_pass_ready(retq_pass_ready),
  .i_retq_pass      (retq_pass)
);
