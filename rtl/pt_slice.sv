// Cache slice

// The slice number is part of the fixed port list and is not needed inside yet
/* verilator lint_off UNUSEDPARAM */
module pt_slice
  import pt_pkg::*;
  import pt_slice_pkg::*;
#(
  parameter int unsigned SLICE_ID = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input cfg_t i_cfg,
  input logic i_mem_ready,

  // Line requests from the request crossbar
  input  logic      i_req_valid,
  output logic      o_req_ready,
  input  line_req_t i_req,

  // Read data and write commits to the response crossbar
  output logic     o_rd_valid,
  input  logic     i_rd_ready,
  output rd_resp_t o_rd,
  output logic     o_wack_valid,
  input  logic     i_wack_ready,
  output wr_ack_t  o_wack,

  // Memory reads and fills
  output logic      o_mrd_valid,
  input  logic      i_mrd_ready,
  output mem_rd_t   o_mrd,
  input  logic      i_fill_valid,
  input  mem_fill_t i_fill,

  // Write-backs from the write-back buffer
  output logic      o_wb_valid,
  input  logic      i_wb_ready,
  output wb_entry_t o_wb,

  // Set-walker operations, the ways and lines the walker holds, and drain tracking
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                        i_wop_valid,
  output logic                        o_wop_ready,
  input  walk_op_t                    i_wop,
  output logic                        o_wres_valid,
  output walk_res_t                   o_wres,
  input  logic       [WALK_HOLDS-1:0] i_hold_valid,
  input  set_t       [WALK_HOLDS-1:0] i_hold_set,
  input  way_t       [WALK_HOLDS-1:0] i_hold_way,
  input  logic       [WALK_HOLDS-1:0] i_hold_addr_valid,
  input  line_addr_t [WALK_HOLDS-1:0] i_hold_addr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       [  NUM_MSHR-1:0] o_mshr_busy,
  output logic       [  NUM_MSHR-1:0] o_mshr_free,
  output logic                        o_retq_empty,
  output logic       [     WBB_W:0]   o_wbb_count,
  output logic                        o_wbb_pop,

  // Errors, error injection and counter events
  output logic       [SLICE_ERR_SRC-1:0] o_err_valid,
  output err_rep_t   [SLICE_ERR_SRC-1:0] o_err,
  output logic       [              2:0] o_corrected,
  input  inj_t                           i_inj,
  output logic                           o_inj_done,
  output slice_evt_t                     o_evt,

  // Status
  output logic o_init_done,
  output logic o_idle,
  output logic o_empty
);

  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned WACK_W = $bits(wr_ack_t);

  // MSHR file view
  logic       [    NUM_MSHR-1:0] mshr_valid;
  line_addr_t [    NUM_MSHR-1:0] mshr_addr;
  logic       [    NUM_MSHR-1:0] mshr_rd_mergeable;
  logic       [    NUM_MSHR-1:0] mshr_wr_mergeable;
  logic                          mshr_alloc_ready;
  mshr_idx_t                     mshr_alloc_idx;
  logic       [    NUM_MSHR-1:0] resv_valid;
  set_t       [    NUM_MSHR-1:0] resv_set;
  way_t       [    NUM_MSHR-1:0] resv_way;
  logic       [    NUM_MSHR-1:0] victim_valid;
  line_addr_t [    NUM_MSHR-1:0] victim_addr;
  logic                          mop_valid;
  logic                          mop_ready;
  mop_t                          mop;
  logic                          ret_valid;
  logic                          ret_ready;
  rd_resp_t                      ret;
  logic                          mshr_wb_valid;
  logic                          mshr_wb_ready;
  wb_entry_t                     mshr_wb;
  logic                          mshr_idle;

  // WBB view
  logic                          wbb_push_valid;
  logic                          wbb_push_ready;
  wb_entry_t                     wbb_push;
  logic       [         WBB_W:0] wbb_free_count;
  logic       [     NUM_WBB-1:0] wbb_cam_valid;
  line_addr_t [     NUM_WBB-1:0] wbb_cam_addr;
  logic                          wbb_idle;

  // Arbiter
  logic                          p0_valid;
  pass_t                         p0_pass;
  logic                          return_reserve;
  logic                          wack_reserve;
  logic                          replay_issue;

  // Lookup
  logic                          p1_valid;
  set_t                          p1_set;
  logic                          p2_valid;
  set_t                          p2_set;
  logic       [             1:0] new_in_flight;
  logic                          pipe_busy;
  logic                          inval_valid;
  set_t                          inval_set;
  way_t                          inval_way;
  logic                          inval_was_valid;
  logic                          p3_valid;
  stage3_t                       p3;
  logic                          p3_victim_valid;
  line_addr_t                    p3_victim_addr;

  // Decision
  logic                          cmd_valid;
  mshr_cmd_t                     cmd;
  logic                          mres_valid;
  mres_t                         mres;
  logic                          dop_valid;
  dop_t                          dop;
  logic                          victim_read;
  line_addr_t                    victim_read_addr;
  logic                          wbb_credit;
  logic                          state_write;
  set_state_t                    state_wdata;
  logic                          wack_push;
  wr_ack_t                       wack_push_data;
  logic                          wack_release;
  logic                          return_release;

  // Replay queue
  logic       [REPLAY_DEPTH-1:0] replay_valid;
  line_addr_t [REPLAY_DEPTH-1:0] replay_addr;
  logic       [      REPLAY_W:0] replay_count;
  logic                          replay_issue_valid;
  logic       [    REPLAY_W-1:0] replay_issue_idx;
  line_req_t                     replay_issue_req;
  logic                          replay_push;
  line_req_t                     replay_push_req;
  logic                          replay_requeue;
  logic                          replay_done;
  logic       [    REPLAY_W-1:0] replay_idx;
  logic                          replay_wake;
  logic       [    NUM_MSHR-1:0] mshr_valid_q;
  logic       [    NUM_MSHR-1:0] victim_valid_q;
  logic       [     NUM_WBB-1:0] wbb_cam_valid_q;

  // Return path and acks
  logic                          dres_valid;
  dres_t                         dres;
  logic       [RETURN_CNT_W-1:0] return_free;
  logic                          return_empty;
  logic       [  WACK_CNT_W-1:0] wack_free;
  logic                          wack_empty;
  logic       [      WACK_W-1:0] wack_out;
  logic                          victim_idle;
  logic                          init_done;
  logic                          idle_r;

  // Errors and injection
  logic                          data_err_valid;
  err_rep_t                      data_err;
  logic                          data_inj_done;
  logic                          fill_err_valid;
  err_rep_t                      fill_err;
  inj_t                          data_inj;
  mshr_fwd_t                     fwd;

  pt_slice_arb u_arb (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_inval_valid    (inval_valid),
    .i_inval_set      (inval_set),
    .i_inval_way      (inval_way),
    .i_inval_was_valid(inval_was_valid),
    .i_mop_valid      (mop_valid),
    .o_mop_ready      (mop_ready),
    .i_mop            (mop),
    .i_replay_valid   (replay_issue_valid),
    .i_replay_idx     (replay_issue_idx),
    .i_replay_req     (replay_issue_req),
    .o_replay_issue   (replay_issue),
    .i_req_valid      (i_req_valid),
    .o_req_ready      (o_req_ready),
    .i_req            (i_req),
    .i_replay_count   (replay_count),
    .i_new_in_flight  (new_in_flight),
    .i_return_free    (return_free),
    .i_wack_free      (wack_free),
    .i_p1_valid       (p1_valid),
    .i_p1_set         (p1_set),
    .i_p2_valid       (p2_valid),
    .i_p2_set         (p2_set),
    .o_valid          (p0_valid),
    .o_pass           (p0_pass),
    .o_return_reserve (return_reserve),
    .o_wack_reserve   (wack_reserve),
    .o_init_done      (init_done)
  );

  pt_slice_lookup u_lookup (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (i_cfg),
    .i_valid          (p0_valid),
    .i_pass           (p0_pass),
    .i_mshr_valid     (mshr_valid),
    .i_mshr_addr      (mshr_addr),
    .i_resv_valid     (resv_valid),
    .i_resv_set       (resv_set),
    .i_resv_way       (resv_way),
    .i_victim_valid   (victim_valid),
    .i_victim_addr    (victim_addr),
    .i_wbb_valid      (wbb_cam_valid),
    .i_wbb_addr       (wbb_cam_addr),
    .i_replay_valid   (replay_valid),
    .i_replay_addr    (replay_addr),
    .i_state_write    (state_write),
    .i_state_wdata    (state_wdata),
    .o_p1_valid       (p1_valid),
    .o_p1_set         (p1_set),
    .o_p2_valid       (p2_valid),
    .o_p2_set         (p2_set),
    .o_new_in_flight  (new_in_flight),
    .o_busy           (pipe_busy),
    .o_inval_valid    (inval_valid),
    .o_inval_set      (inval_set),
    .o_inval_way      (inval_way),
    .o_inval_was_valid(inval_was_valid),
    .o_p3_valid       (p3_valid),
    .o_p3             (p3),
    .o_p3_victim_valid(p3_victim_valid),
    .o_p3_victim_addr (p3_victim_addr)
  );

  pt_slice_ctrl u_ctrl (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (i_cfg),
    .i_mem_ready     (i_mem_ready),
    .i_valid         (p3_valid),
    .i_p3            (p3),
    .i_victim_valid  (p3_victim_valid),
    .i_victim_addr   (p3_victim_addr),
    .i_mshr_valid    (mshr_valid),
    .i_rd_mergeable  (mshr_rd_mergeable),
    .i_wr_mergeable  (mshr_wr_mergeable),
    .i_alloc_ready   (mshr_alloc_ready),
    .i_alloc_idx     (mshr_alloc_idx),
    .i_wbb_credit    (wbb_credit),
    .o_cmd_valid     (cmd_valid),
    .o_cmd           (cmd),
    .o_mres_valid    (mres_valid),
    .o_mres          (mres),
    .o_dop_valid     (dop_valid),
    .o_dop           (dop),
    .o_victim_read   (victim_read),
    .o_victim_addr   (victim_read_addr),
    .o_state_write   (state_write),
    .o_state_wdata   (state_wdata),
    .o_wack_valid    (wack_push),
    .o_wack          (wack_push_data),
    .o_wack_release  (wack_release),
    .o_return_release(return_release),
    .o_replay_push   (replay_push),
    .o_replay_req    (replay_push_req),
    .o_replay_requeue(replay_requeue),
    .o_replay_done   (replay_done),
    .o_replay_idx    (replay_idx),
    .o_empty         (o_empty)
  );

  // Wake replayed requests when an MSHR, victim or WBB entry is released
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_valid_q    <= '0;
      victim_valid_q  <= '0;
      wbb_cam_valid_q <= '0;
    end else begin
      mshr_valid_q    <= mshr_valid;
      victim_valid_q  <= victim_valid;
      wbb_cam_valid_q <= wbb_cam_valid;
    end
  end

  assign replay_wake = (|(mshr_valid_q & ~mshr_valid)) || (|(victim_valid_q & ~victim_valid)) ||
      (|(wbb_cam_valid_q & ~wbb_cam_valid));

  pt_replay_queue u_replay_queue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_valid      (replay_valid),
    .o_addr       (replay_addr),
    .o_count      (replay_count),
    .o_issue_valid(replay_issue_valid),
    .o_issue_idx  (replay_issue_idx),
    .o_issue_req  (replay_issue_req),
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
    .i_mrd_ready   (i_mrd_ready),
    .o_mrd         (o_mrd),
    .i_fill_valid  (i_fill_valid),
    .i_fill        (i_fill),
    .o_ret_valid   (ret_valid),
    .i_ret_ready   (ret_ready),
    .o_ret         (ret),
    .o_wb_valid    (mshr_wb_valid),
    .i_wb_ready    (mshr_wb_ready),
    .o_wb          (mshr_wb),
    .i_fwd_valid   (1'b0),
    .i_fwd         (fwd),
    .o_err_valid   (fill_err_valid),
    .o_err         (fill_err),
    .o_busy        (o_mshr_busy),
    .o_free        (o_mshr_free),
    .o_idle        (mshr_idle)
  );

  assign fwd = '0;

  pt_data_array u_data_array (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dop_valid (dop_valid),
    .i_dop       (dop),
    .o_dres_valid(dres_valid),
    .o_dres      (dres),
    .i_inj       (data_inj),
    .o_inj_done  (data_inj_done),
    .o_err_valid (data_err_valid),
    .o_err       (data_err),
    .o_corrected (o_corrected)
  );

  // Route an armed injection to the data array or the tag array
  always_comb begin
    data_inj     = i_inj;
    data_inj.arm = i_inj.arm && !i_inj.tag;
  end

  pt_return_queue u_return_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_reserve   (return_reserve),
    .i_release   (return_release),
    .o_free      (return_free),
    .i_dres_valid(dres_valid),
    .i_dres      (dres),
    .i_ret_valid (ret_valid),
    .o_ret_ready (ret_ready),
    .i_ret       (ret),
    .o_rd_valid  (o_rd_valid),
    .i_rd_ready  (i_rd_ready),
    .o_rd        (o_rd),
    .o_empty     (return_empty)
  );

  pt_slice_fifo #(
    .WIDTH(WACK_W),
    .DEPTH(WACK_DEPTH)
  ) u_wack_queue (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reserve(wack_reserve),
    .i_release(wack_release),
    .o_free   (wack_free),
    .i_push   (wack_push),
    .i_data   (wack_push_data),
    .o_valid  (o_wack_valid),
    .i_ready  (i_wack_ready),
    .o_data   (wack_out),
    .o_empty  (wack_empty)
  );

  assign o_wack = wr_ack_t'(wack_out);

  pt_slice_victim u_victim (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_read      (victim_read),
    .i_addr      (victim_read_addr),
    .o_credit    (wbb_credit),
    .i_dres_valid(dres_valid),
    .i_dres      (dres),
    .i_mshr_valid(mshr_wb_valid),
    .o_mshr_ready(mshr_wb_ready),
    .i_mshr      (mshr_wb),
    .o_push_valid(wbb_push_valid),
    .i_push_ready(wbb_push_ready),
    .o_push      (wbb_push),
    .i_free_count(wbb_free_count),
    .o_idle      (victim_idle)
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
    .i_mem_ready (i_wb_ready),
    .o_mem       (o_wb),
    .o_idle      (wbb_idle)
  );

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !p0_valid && !pipe_busy && (replay_count == '0) && mshr_idle && wbb_idle &&
          return_empty && wack_empty && victim_idle;
    end
  end

  assign o_idle      = idle_r;
  assign o_init_done = init_done;

  // Walker interface, not yet served
  assign o_wop_ready  = 1'b0;
  assign o_wres_valid = 1'b0;
  assign o_wres       = '0;
  assign o_retq_empty = 1'b1;
  assign o_wbb_count  = (WBB_W + 1)'(NUM_WBB) - wbb_free_count;
  assign o_wbb_pop    = o_wb_valid && i_wb_ready;

  // Error reports: data words, tags, fills
  assign o_err_valid  = {fill_err_valid, 1'b0, data_err_valid};
  assign o_err[0]     = data_err;
  assign o_err[1]     = '0;
  assign o_err[2]     = fill_err;
  assign o_inj_done   = data_inj_done;
  assign o_evt        = '0;

`ifndef SYNTHESIS
  // Request crossbar handshake
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid && !o_req_ready) |=> (i_req_valid && $stable(
      i_req
  )));

  // Write-back handshake
  a_wb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wb_valid && !i_wb_ready) |=> (o_wb_valid && $stable(
      o_wb
  )));

  // Nothing is accepted before the initialization walk ends
  a_init_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready |-> o_init_done);

  // Data commands leave one cycle after a pass in P3
  a_dop_from_p3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dop_valid |-> $past(p3_valid));
`endif

endmodule
