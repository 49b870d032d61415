// Control, CAR, maintenance and injection registers

module pt_regs_bank
  import pt_pkg::*;
  import pt_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Write data and register selects
  input logic                  i_write_en,
  input logic [APB_DATA_W-1:0] i_wdata,
  input logic                  i_sel_ctrl,
  input logic                  i_sel_sc_cfg,
  input logic [ NUM_PARTS-1:0] i_sel_part_mask,
  input logic                  i_sel_car_ctrl,
  input logic                  i_sel_car_base_lo,
  input logic                  i_sel_car_base_hi,
  input logic                  i_sel_maint_start_lo,
  input logic                  i_sel_maint_start_hi,
  input logic                  i_sel_maint_end_lo,
  input logic                  i_sel_maint_end_hi,
  input logic                  i_sel_maint_sel,
  input logic                  i_sel_err_inj,
  input logic                  i_sel_err_inj_bits,

  // Value checks and checked commands
  input ctrl_t     i_ctrl_wr,
  input logic      i_ctrl_legal,
  input logic      i_sc_cfg_legal,
  input logic      i_part_mask_legal,
  input car_ctrl_t i_car_ctrl_wr,
  input logic      i_car_ctrl_legal,
  input logic      i_car_base_legal,
  input logic      i_maint_cmd_en,
  input logic      i_maint_start_wr,
  input logic      i_car_cmd_en,
  input logic      i_car_enter_wr,
  input logic      i_car_exit_wr,

  // Block and controller state
  input logic i_empty,
  input logic i_idle,
  input logic i_car_live,
  input logic i_car_busy,
  input logic i_maint_busy,

  // Register values
  output ctrl_t                      o_ctrl,
  output sc_cfg_t                    o_sc_cfg,
  output way_mask_t  [NUM_PARTS-1:0] o_part_mask,
  output car_ctrl_t                  o_car_ctrl,
  output logic       [   ADDR_W-1:0] o_car_base,
  output maint_cmd_t                 o_maint_cmd,
  output logic       [   ADDR_W-1:0] o_maint_start,
  output logic       [   ADDR_W-1:0] o_maint_end,
  output maint_sel_t                 o_maint_sel,
  output err_inj_t                   o_err_inj,
  output inj_bits_t                  o_inj_bits,

  // Busy flags, counting a command just issued
  output logic o_car_busy,
  output logic o_maint_busy,

  // Error injection, one slice at a time
  output inj_t [MAX_SLICES-1:0] o_inj,
  input  logic [MAX_SLICES-1:0] i_inj_done,

  // Maintenance and CAR commands
  output maint_req_t o_maint_req
);

  // Registers
  ctrl_t                        ctrl_r;
  sc_cfg_t                      sc_cfg_r;
  way_mask_t  [  NUM_PARTS-1:0] part_mask_r;
  car_ctrl_t                    car_ctrl_r;
  logic       [     ADDR_W-1:0] car_base_r;
  maint_cmd_t                   maint_cmd_r;
  logic       [     ADDR_W-1:0] maint_start_r;
  logic       [     ADDR_W-1:0] maint_end_r;
  maint_sel_t                   maint_sel_r;
  err_inj_t                     err_inj_r;
  inj_bits_t                    inj_bits_r;
  inj_bits_t                    armed_bits_r;
  logic       [  INJ_QUIET-1:0] inj_quiet_r;
  logic                         inj_done;

  // Command issue
  logic                         maint_go_r;
  logic                         car_enter_r;
  logic                         car_exit_r;
  logic       [LAUNCH_HOLD-1:0] maint_launch_r;
  logic       [LAUNCH_HOLD-1:0] car_launch_r;
  walk_cmd_t                    walk_cmd;

  // Assertion terms
  logic                         part_masks_nonzero;
  logic                         car_held;

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r.enable         <= 1'b0;
      ctrl_r.slices_log2    <= SLICES_RESET;
      ctrl_r.policy_plru    <= 1'b0;
      ctrl_r.ret_enable     <= 1'b0;
      ctrl_r.probe_parallel <= 1'b0;
      sc_cfg_r.alpha        <= ALPHA_RESET;
      sc_cfg_r.sct_limit    <= SCT_LIMIT_MAX;
      for (int n = 0; n < NUM_PARTS; n++) begin
        part_mask_r[n] <= '1;
      end
    end else begin
      if (i_write_en && i_sel_ctrl && i_ctrl_legal) begin
        ctrl_r <= i_ctrl_wr;
      end
      if (i_write_en && i_sel_sc_cfg && i_sc_cfg_legal) begin
        sc_cfg_r.alpha     <= i_wdata[ALPHA_W-1:0];
        sc_cfg_r.sct_limit <= i_wdata[SCT_LIMIT_LSB+:SCT_LIMIT_W];
      end
      for (int n = 0; n < NUM_PARTS; n++) begin
        if (i_write_en && i_sel_part_mask[n] && i_part_mask_legal) begin
          part_mask_r[n] <= i_wdata[NUM_WAYS-1:0];
        end
      end
    end
  end

  // CAR registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_ctrl_r.part      <= '0;
      car_ctrl_r.exit_mode <= CAR_EXIT_KEEP;
      car_ctrl_r.ways      <= CAR_WAYS_W'(1);
      car_base_r           <= '0;
    end else begin
      if (i_write_en && i_sel_car_ctrl && i_car_ctrl_legal) begin
        car_ctrl_r <= i_car_ctrl_wr;
      end
      if (i_write_en && i_sel_car_base_lo && i_car_base_legal) begin
        car_base_r[APB_DATA_W-1:0] <= i_wdata;
      end
      if (i_write_en && i_sel_car_base_hi && i_car_base_legal) begin
        car_base_r[ADDR_W-1:APB_DATA_W] <= i_wdata[BASE_HI_W-1:0];
      end
    end
  end

  // Maintenance and injection registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_cmd_r   <= '0;
      maint_start_r <= '0;
      maint_end_r   <= '0;
      maint_sel_r   <= '0;
      err_inj_r     <= '0;
      inj_bits_r    <= '0;
      armed_bits_r  <= '0;
    end else begin
      if (i_maint_cmd_en) begin
        maint_cmd_r.op    <= i_wdata[MAINT_OP_LSB+:2];
        maint_cmd_r.scope <= i_wdata[MAINT_SCOPE_LSB+:2];
      end
      if (i_write_en && i_sel_maint_start_lo) begin
        maint_start_r[APB_DATA_W-1:0] <= i_wdata;
      end
      if (i_write_en && i_sel_maint_start_hi) begin
        maint_start_r[ADDR_W-1:APB_DATA_W] <= i_wdata[BASE_HI_W-1:0];
      end
      if (i_write_en && i_sel_maint_end_lo) begin
        maint_end_r[APB_DATA_W-1:0] <= i_wdata;
      end
      if (i_write_en && i_sel_maint_end_hi) begin
        maint_end_r[ADDR_W-1:APB_DATA_W] <= i_wdata[BASE_HI_W-1:0];
      end
      if (i_write_en && i_sel_maint_sel) begin
        maint_sel_r.part  <= i_wdata[MAINT_SEL_PART_LSB+:PART_W];
        maint_sel_r.set   <= i_wdata[MAINT_SEL_SET_LSB+:SET_W];
        maint_sel_r.way   <= i_wdata[MAINT_SEL_WAY_LSB+:WAY_W];
        maint_sel_r.slice <= i_wdata[MAINT_SEL_SLICE_LSB+:SLICE_W];
      end
      if (i_write_en && i_sel_err_inj) begin
        err_inj_r    <= err_inj_t'(i_wdata[ERR_INJ_W-1:0]);
        armed_bits_r <= inj_bits_r;
      end else if (inj_done) begin
        err_inj_r.arm <= 1'b0;
      end
      if (i_write_en && i_sel_err_inj_bits) begin
        inj_bits_r.bit_a <= i_wdata[INJ_BIT_A_LSB+:INJ_BIT_W];
        inj_bits_r.bit_b <= i_wdata[INJ_BIT_B_LSB+:INJ_BIT_W];
      end
    end
  end

  assign o_ctrl        = ctrl_r;
  assign o_sc_cfg      = sc_cfg_r;
  assign o_part_mask   = part_mask_r;
  assign o_car_ctrl    = car_ctrl_r;
  assign o_car_base    = car_base_r;
  assign o_maint_cmd   = maint_cmd_r;
  assign o_maint_start = maint_start_r;
  assign o_maint_end   = maint_end_r;
  assign o_maint_sel   = maint_sel_r;
  assign o_err_inj     = err_inj_r;
  assign o_inj_bits    = inj_bits_r;

  // Injection: only the chosen slice sees the arming, with the bits of ERR_INJ_BITS as they
  // stood at the ERR_INJ write, so a later ERR_INJ_BITS write waits for the next arming. For
  // INJ_QUIET cycles after ERR_INJ is written the arming is withheld and a done is ignored, so
  // a done of the previous arming cannot end the new one and the slice sees the arming drop
  // before it starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_quiet_r <= '0;
    end else begin
      inj_quiet_r <= {inj_quiet_r[INJ_QUIET-2:0], i_write_en && i_sel_err_inj};
    end
  end

  assign inj_done = i_inj_done[err_inj_r.slice] && !(|inj_quiet_r);

  always_comb begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      o_inj[s] = '0;
      if (err_inj_r.slice == slice_t'(s)) begin
        o_inj[s].arm      = err_inj_r.arm && !(|inj_quiet_r);
        o_inj[s].tag      = err_inj_r.tag;
        o_inj[s].two_bits = err_inj_r.two_bits;
        o_inj[s].bit_a    = armed_bits_r.bit_a;
        o_inj[s].bit_b    = armed_bits_r.bit_b;
      end
    end
  end

  // Issue maintenance and CAR commands as one-cycle pulses after the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_go_r     <= 1'b0;
      car_enter_r    <= 1'b0;
      car_exit_r     <= 1'b0;
      maint_launch_r <= '0;
      car_launch_r   <= '0;
    end else begin
      maint_go_r <= i_maint_cmd_en && i_maint_start_wr;
      car_enter_r <= i_car_cmd_en && i_car_enter_wr;
      car_exit_r <= i_car_cmd_en && i_car_exit_wr;
      maint_launch_r <= {maint_launch_r[LAUNCH_HOLD-2:0], i_maint_cmd_en && i_maint_start_wr};
      car_launch_r <= {
        car_launch_r[LAUNCH_HOLD-2:0], i_car_cmd_en && (i_car_enter_wr || i_car_exit_wr)
      };
    end
  end

  // Take the busy flags from the controller. A command just issued counts as busy for
  // LAUNCH_HOLD cycles, until the controller's own flag can show it.
  assign o_car_busy   = i_car_busy || (|car_launch_r);
  assign o_maint_busy = i_maint_busy || (|maint_launch_r);

  // Fill the walk command from the registers, which already hold the command's write. The
  // command has no slice field, so a set/way command names its slice in the low bits of start.
  always_comb begin
    walk_cmd           = '0;
    walk_cmd.kind      = WCMD_MAINT;
    walk_cmd.writeback = maint_cmd_r.op[0];
    if (car_enter_r) begin
      walk_cmd.kind      = WCMD_CAR_ENTER;
      walk_cmd.writeback = 1'b1;
    end else if (car_exit_r) begin
      walk_cmd.kind      = (car_ctrl_r.exit_mode == CAR_EXIT_DISCARD) ? WCMD_CAR_DISCARD :
          WCMD_CAR_FLUSH;
      walk_cmd.writeback = car_ctrl_r.exit_mode == CAR_EXIT_FLUSH;
    end
    walk_cmd.op          = maint_cmd_r.op;
    walk_cmd.scope       = maint_scope_e'(maint_cmd_r.scope);
    walk_cmd.start       = maint_start_r[ADDR_W-1:OFFSET_W];
    walk_cmd.last        = maint_end_r[ADDR_W-1:OFFSET_W];
    walk_cmd.part        = maint_sel_r.part;
    walk_cmd.set         = maint_sel_r.set;
    walk_cmd.way         = maint_sel_r.way;
    walk_cmd.slice       = maint_sel_r.slice;
    walk_cmd.car_ways    = car_ctrl_r.ways;
    walk_cmd.car_base    = car_base_r[ADDR_W-1:OFFSET_W];
    walk_cmd.car_part    = car_ctrl_r.part;
    walk_cmd.slices_log2 = ctrl_r.slices_log2;
  end

  always_comb begin
    o_maint_req             = '0;
    o_maint_req.maint_start = maint_go_r;
    o_maint_req.car_enter   = car_enter_r;
    o_maint_req.car_exit    = car_exit_r;
    o_maint_req.cmd         = walk_cmd;
    o_maint_req.exit_mode   = car_ctrl_r.exit_mode;
  end

  // Register invariants
  always_comb begin
    part_masks_nonzero = 1'b1;
    for (int n = 0; n < NUM_PARTS; n++) begin
      if (part_mask_r[n] == '0) part_masks_nonzero = 1'b0;
    end
  end

  a_slices_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_r.slices_log2 != SLICES_ILLEGAL);

  a_slices_change_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write_en && i_sel_ctrl && i_ctrl_legal && (i_ctrl_wr.slices_log2 != ctrl_r.slices_log2))
      |-> (!ctrl_r.enable && !i_ctrl_wr.enable && i_empty && i_idle));

  a_sct_limit_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sc_cfg_r.sct_limit <= SCT_LIMIT_MAX);

  a_part_masks_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_masks_nonzero);

  a_car_ways_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (car_ctrl_r.ways != '0) && (car_ctrl_r.ways <= CAR_WAYS_MAX));

  // The window's registers hold while CAR is live or busy
  assign car_held = i_car_live || o_car_busy;

  a_car_ctrl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) car_held |=> $stable(car_ctrl_r));

  a_car_base_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) car_held |=> $stable(car_base_r));

  // Commands leave only as legal single pulses
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {maint_go_r, car_enter_r, car_exit_r}
  ));

  a_maint_start_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_go_r |-> (maint_cmd_r.op != '0) && !$past(
      i_maint_busy
  ));

  a_car_enter_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) car_enter_r |-> ctrl_r.enable && !$past(
      i_car_live
  ) && !$past(
      i_car_busy
  ));

  a_car_exit_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) car_exit_r |-> $past(
      i_car_live
  ) && !$past(
      i_car_busy
  ));

  // Only the chosen slice sees an arming
  logic [MAX_SLICES-1:0] inj_arms;

  always_comb begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      inj_arms[s] = o_inj[s].arm;
    end
  end

  a_inj_one_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inj_arms));

  // An armed injection keeps its bits
  a_armed_bits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_write_en && i_sel_err_inj) |=> $stable(
      armed_bits_r
  ));

endmodule
