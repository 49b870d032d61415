// Cache slice

module pt_slice
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic   i_clk,
  input logic   i_rst_n,
  input slice_t i_slice_id,
  input cfg_t   i_cfg,
  input logic   i_mem_ready,

  // Line requests from the request crossbar
  input  logic      i_req_valid,
  input  line_req_t i_req,
  output logic      o_req_credit,

  // Read halves and write acks to the response crossbar
  output logic     o_rd_valid,
  output rd_resp_t o_rd,
  input  logic     i_rd_credit,
  output logic     o_wack_valid,
  output wr_ack_t  o_wack,
  input  logic     i_wack_credit,

  // Memory reads and fills
  output logic      o_mrd_valid,
  output mem_rd_t   o_mrd,
  input  logic      i_mrd_credit,
  input  logic      i_fill_valid,
  input  mem_fill_t i_fill,

  // Write-backs; a credit returns once the line is in the memory port's write table
  output logic      o_wb_valid,
  output wb_entry_t o_wb,
  input  logic      i_wb_credit,

  // Maintenance and CAR walks
  input  logic      i_walk_start,
  input  walk_cmd_t i_walk_cmd,
  output logic      o_walk_busy,
  output logic      o_walk_done,

  // Error injection, errors and counter events
  input  inj_t                           i_inj,
  output logic                           o_inj_done,
  output logic       [SLICE_ERR_SRC-1:0] o_err_valid,
  output err_rep_t   [SLICE_ERR_SRC-1:0] o_err,
  output logic       [  CORRECTED_W-1:0] o_corrected,
  output slice_evt_t                     o_evt,

  // Status
  output logic o_init_done,
  output logic o_idle,
  output logic o_empty
);

  localparam int unsigned REQ_W = $bits(line_req_t);

  logic                          rst_n;

  // Configuration stage
  slice_t                        slice_id;
  cfg_t                          cfg;
  logic                          mem_ready;
  way_mask_t   [  NUM_PARTS-1:0] alloc_mask;
  logic                          retain;
  inj_t                          data_inj;
  logic                          tag_inj_arm;
  logic        [SLICE_TAG_W-1:0] tag_inj_flip;

  // Input buffer, captured fills and walk commands
  logic                          req_valid;
  logic        [      REQ_W-1:0] req_data;
  logic                          req_pop;
  logic                          req_empty;
  logic                          fill_valid_r;
  mem_fill_t                     fill_r;
  logic                          walk_start_r;
  walk_cmd_t                     walk_cmd_r;

  // Walker and pipeline
  logic                          wop_valid;
  logic                          wop_ready;
  walk_op_t                      wop;
  logic                          wres_valid;
  walk_res_t                     wres;
  logic                          wb_push_valid;
  line_addr_t                    wb_push_addr;
  logic        [ WALK_HOLDS-1:0] hold_valid;
  set_t        [ WALK_HOLDS-1:0] hold_set;
  way_t        [ WALK_HOLDS-1:0] hold_way;
  logic        [ WALK_HOLDS-1:0] hold_addr_valid;
  line_addr_t  [ WALK_HOLDS-1:0] hold_addr;
  logic        [   NUM_MSHR-1:0] mshr_busy;
  logic        [   NUM_MSHR-1:0] mshr_free;
  logic                          retq_empty;
  logic        [        WBB_W:0] wbb_count;
  logic                          wbb_free;
  logic                          read_grant;
  logic                          read_release;
  logic                          read_done;
  logic                          read_hold;
  logic                          poison_valid;
  poison_rep_t                   poison;
  logic                          poison_idle;
  logic                          core_idle;
  logic                          walk_idle;
  logic                          idle_r;

  // Reset stage of the slice
  pt_rst_stage u_rst (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_rst_n(rst_n)
  );

  pt_slice_cfg u_cfg (
    .i_clk         (i_clk),
    .i_slice_id    (i_slice_id),
    .i_cfg         (i_cfg),
    .i_mem_ready   (i_mem_ready),
    .i_inj         (i_inj),
    .o_data_inj    (data_inj),
    .o_slice_id    (slice_id),
    .o_cfg         (cfg),
    .o_mem_ready   (mem_ready),
    .o_alloc_ways  (alloc_mask),
    .o_retain      (retain),
    .o_tag_inj_arm (tag_inj_arm),
    .o_tag_inj_flip(tag_inj_flip)
  );

  // Line requests enter the input buffer's capture flop, which P0 reads the next cycle
  // through the buffer's bypass
  pt_credit_fifo #(
    .WIDTH(REQ_W),
    .DEPTH(REQ_CREDITS)
  ) u_req_buf (
    .i_clk   (i_clk),
    .i_rst_n (rst_n),
    .i_valid (i_req_valid),
    .i_data  (i_req),
    .o_credit(o_req_credit),
    .o_valid (req_valid),
    .o_data  (req_data),
    .i_pop   (req_pop),
    .o_empty (req_empty)
  );

  // Capture fills and walk commands
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fill_valid_r <= 1'b0;
      walk_start_r <= 1'b0;
    end else begin
      fill_valid_r <= i_fill_valid;
      walk_start_r <= i_walk_start;
    end
  end

  // The payloads take no enable, so a valid pin drives only its own flop. The fill and the
  // walk command are used only in the cycle their captured valid is set.
  always_ff @(posedge i_clk) begin
    fill_r     <= i_fill;
    walk_cmd_r <= i_walk_cmd;
  end

  pt_set_walker u_walker (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_slice_id       (slice_id),
    .i_mem_ready      (mem_ready),
    .i_car_live       (cfg.car_live),
    .i_lock_mask      (cfg.lock_mask),
    .i_start          (walk_start_r),
    .i_cmd            (walk_cmd_r),
    .o_busy           (o_walk_busy),
    .o_done           (o_walk_done),
    .o_idle           (walk_idle),
    .o_wop_valid      (wop_valid),
    .i_wop_ready      (wop_ready),
    .o_wop            (wop),
    .i_wres_valid     (wres_valid),
    .i_wres           (wres),
    .o_hold_valid     (hold_valid),
    .o_hold_set       (hold_set),
    .o_hold_way       (hold_way),
    .o_hold_addr_valid(hold_addr_valid),
    .o_hold_addr      (hold_addr),
    .i_mshr_busy      (mshr_busy),
    .i_mshr_free      (mshr_free),
    .i_retq_empty     (retq_empty),
    .i_wbb_count      (wbb_count),
    .i_wbb_free       (wbb_free),
    .i_wb_push_valid  (wb_push_valid),
    .i_wb_push_addr   (wb_push_addr),
    .i_read_grant     (read_grant),
    .i_read_release   (read_release),
    .i_read_done      (read_done),
    .i_poison_valid   (poison_valid),
    .i_poison         (poison),
    .o_read_hold      (read_hold),
    .o_poison_idle    (poison_idle)
  );

  pt_slice_core u_core (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_slice_id       (slice_id),
    .i_cfg            (cfg),
    .i_alloc_ways     (alloc_mask),
    .i_retain         (retain),
    .i_data_inj       (data_inj),
    .i_tag_inj_arm    (tag_inj_arm),
    .i_tag_inj_flip   (tag_inj_flip),
    .i_req_valid      (req_valid),
    .o_req_pop        (req_pop),
    .i_req            (line_req_t'(req_data)),
    .o_rd_valid       (o_rd_valid),
    .o_rd             (o_rd),
    .i_rd_credit      (i_rd_credit),
    .o_wack_valid     (o_wack_valid),
    .o_wack           (o_wack),
    .i_wack_credit    (i_wack_credit),
    .o_mrd_valid      (o_mrd_valid),
    .o_mrd            (o_mrd),
    .i_mrd_credit     (i_mrd_credit),
    .i_fill_valid     (fill_valid_r),
    .i_fill           (fill_r),
    .o_wb_valid       (o_wb_valid),
    .o_wb             (o_wb),
    .i_wb_credit      (i_wb_credit),
    .i_wop_valid      (wop_valid),
    .o_wop_ready      (wop_ready),
    .i_wop            (wop),
    .o_wres_valid     (wres_valid),
    .o_wres           (wres),
    .o_wb_push_valid  (wb_push_valid),
    .o_wb_push_addr   (wb_push_addr),
    .i_hold_valid     (hold_valid),
    .i_hold_set       (hold_set),
    .i_hold_way       (hold_way),
    .i_hold_addr_valid(hold_addr_valid),
    .i_hold_addr      (hold_addr),
    .o_mshr_busy      (mshr_busy),
    .o_mshr_free      (mshr_free),
    .o_retq_empty     (retq_empty),
    .o_wbb_count      (wbb_count),
    .o_wbb_free       (wbb_free),
    .o_err_valid      (o_err_valid),
    .o_err            (o_err),
    .o_corrected      (o_corrected),
    .o_inj_done       (o_inj_done),
    .o_evt            (o_evt),
    .o_read_grant     (read_grant),
    .o_read_release   (read_release),
    .o_read_done      (read_done),
    .o_poison_valid   (poison_valid),
    .o_poison         (poison),
    .i_read_hold      (read_hold),
    .o_init_done      (o_init_done),
    .o_idle_next      (core_idle),
    .o_empty          (o_empty)
  );

  // Idle: nothing in the pipeline or the walker, the input buffer empty and every credit home
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= core_idle && req_empty && !fill_valid_r && !walk_start_r && walk_idle &&
          poison_idle;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  // Nothing leaves the slice in reset: no valid, no credit, no status
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !rst_n |=> !(o_req_credit || o_rd_valid || o_wack_valid ||
      o_mrd_valid || o_wb_valid || o_walk_done || o_walk_busy || o_inj_done || (|o_err_valid) ||
      o_init_done || o_idle));

  // Every credit is home while the slice shows idle
  a_credits_home :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_idle |-> int'(u_core.u_return_queue.credits_r) == RD_CREDITS &&
      int'(u_core.u_wack_queue.credits_r) == WACK_CREDITS &&
      int'(u_core.u_mshr_file.u_mem_rd.credits_r) == MRD_CREDITS &&
      int'(u_core.u_wbb.credits_r) == WB_CREDITS && !o_req_credit);

  // No retention is decided once the walker has left its start settle, so the walker's wait
  // for the retention queue covers them all. The configuration stage delays noretain by two
  // cycles more than the walk start, which the settle covers.
  a_noretain_in_settle :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      u_core.retq_push |->
      u_walker.phase_r inside {pt_walk_pkg::WALK_IDLE, pt_walk_pkg::WALK_SETTLE_IN});

  // A walk is done only once every write-back buffer entry it waited for has its credit
  a_walk_done_credited :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_walk_done |-> $past(
      u_walker.wbb_wait_r
  ) == '0);

  // One injection an arming: after an injection, the next one needs the slice's copy of ARM
  // to have dropped, however long that copy lags the register file
  logic inj_spent_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) inj_spent_r <= 1'b0;
    else if (u_core.data_inj_now || u_core.u_lookup.inj_now) inj_spent_r <= 1'b1;
    else if (!u_core.u_data_array.inj_live_r && !tag_inj_arm) inj_spent_r <= 1'b0;
  end

  a_inject_once_an_arming :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      u_core.data_inj_now || u_core.u_lookup.inj_now |-> !inj_spent_r);
`endif

endmodule
