// Maintenance and CAR controller

module pt_maint_ctrl
  import pt_pkg::*;
  import pt_walk_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_mem_ready,
  input logic [1:0] i_slices_log2,

  // Commands from the register file, and status back to it and to the slices
  input  maint_req_t    i_req,
  output maint_status_t o_status,

  // Set walkers
  output logic      [MAX_SLICES-1:0] o_walk_start,
  output walk_cmd_t                  o_walk_cmd,
  input  logic      [MAX_SLICES-1:0] i_walk_busy,
  input  logic      [MAX_SLICES-1:0] i_walk_done,

  // Writes awaiting their B on the manager port
  input logic [MEM_WR_SLOTS-1:0] i_wr_busy,
  input logic [MEM_WR_SLOTS-1:0] i_wr_free
);

  localparam int unsigned LOCK_W = NUM_WAYS + 1;

  // The walk start leaves this many cycles after noretain and the lock mask rise, so that it
  // reaches a slice's walker in the cycle those reach the slice's decisions: the configuration
  // passes the register file's copy, the slice's capture and the slice's own stage, the start
  // only the slice's capture.
  localparam int unsigned START_LAG = 2;

  // Requests waiting for the walkers
  logic                                   maint_pend_r;
  walk_cmd_t                              maint_cmd_r;
  logic                                   car_pend_r;
  walk_cmd_t                              car_cmd_r;

  // Running walk
  ctrl_phase_e                            phase_r;
  walk_cmd_t                              walk_cmd_r;
  logic                                   walk_car_r;
  logic        [          MAX_SLICES-1:0] walk_start_r;
  logic        [          MAX_SLICES-1:0] walk_left_r;
  logic        [           START_LAG-1:0] start_lag_r;
  logic        [        MEM_WR_SLOTS-1:0] wr_wait_r;
  logic        [$clog2(MEM_SETTLE+1)-1:0] settle_r;
  logic                                   done_r;

  // CAR state
  logic                                   car_live_r;
  way_mask_t                              lock_mask_r;
  logic        [                 WAY_W:0] car_ways_r;

  logic        [          MAX_SLICES-1:0] slice_enable;
  logic                                   launch;
  logic                                   launch_car;
  walk_cmd_t                              launch_cmd;
  logic                                   keep_exit;
  logic                                   walk_end;

  // Enabled slices
  always_comb begin
    unique case (i_slices_log2)
      2'd2:    slice_enable = 4'b1111;
      2'd1:    slice_enable = 4'b0011;
      default: slice_enable = 4'b0001;
    endcase
  end

  assign keep_exit  = i_req.car_exit && (i_req.exit_mode == CAR_EXIT_KEEP);

  // Start the next walk, CAR first
  assign launch     = (phase_r == CTRL_IDLE) && (car_pend_r || maint_pend_r);
  assign launch_car = car_pend_r;
  always_comb begin
    launch_cmd             = car_pend_r ? car_cmd_r : maint_cmd_r;
    launch_cmd.slices_log2 = i_slices_log2;
  end

  assign walk_end = (phase_r == CTRL_WRITES) && ((wr_wait_r & ~i_wr_free) == '0);

  // Queue the requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_pend_r <= 1'b0;
      maint_cmd_r  <= '0;
      car_pend_r   <= 1'b0;
      car_cmd_r    <= '0;
    end else begin
      if (launch && !launch_car) begin
        maint_pend_r <= 1'b0;
      end
      if (launch && launch_car) begin
        car_pend_r <= 1'b0;
      end

      if (i_req.maint_start) begin
        maint_pend_r          <= 1'b1;
        maint_cmd_r           <= i_req.cmd;
        maint_cmd_r.kind      <= WCMD_MAINT;
        maint_cmd_r.writeback <= i_req.cmd.op[0];
      end

      if (i_req.car_enter) begin
        car_pend_r          <= 1'b1;
        car_cmd_r           <= i_req.cmd;
        car_cmd_r.kind      <= WCMD_CAR_ENTER;
        car_cmd_r.writeback <= i_mem_ready;
      end else if (i_req.car_exit && !keep_exit) begin
        car_pend_r <= 1'b1;
        car_cmd_r.kind <= (i_req.exit_mode == CAR_EXIT_FLUSH) ? WCMD_CAR_FLUSH : WCMD_CAR_DISCARD;
        car_cmd_r.writeback <= i_req.exit_mode == CAR_EXIT_FLUSH;
        car_cmd_r.car_ways <= car_ways_r;
      end
    end
  end

  // Run one walk on every enabled slice, then wait for its writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= CTRL_IDLE;
      walk_cmd_r   <= '0;
      walk_car_r   <= 1'b0;
      walk_start_r <= '0;
      walk_left_r  <= '0;
      start_lag_r  <= '0;
      wr_wait_r    <= '0;
      settle_r     <= '0;
      done_r       <= 1'b0;
    end else begin
      walk_start_r <= start_lag_r[START_LAG-1] ? walk_left_r : '0;
      start_lag_r  <= {start_lag_r[START_LAG-2:0], 1'b0};
      done_r       <= 1'b0;
      wr_wait_r    <= wr_wait_r & ~i_wr_free;

      unique case (phase_r)
        CTRL_IDLE: begin
          if (launch) begin
            walk_cmd_r  <= launch_cmd;
            walk_car_r  <= launch_car;
            walk_left_r <= slice_enable;
            start_lag_r <= START_LAG'(1);
            phase_r     <= CTRL_WALK;
          end
        end

        CTRL_WALK: begin
          walk_left_r <= walk_left_r & ~i_walk_done;
          if ((walk_left_r & ~i_walk_done) == '0 && walk_start_r == '0 && start_lag_r == '0) begin
            settle_r <= '0;
            phase_r  <= CTRL_SETTLE;
          end
        end

        // A line handed to the memory port in the walker's last cycle reaches the write
        // table a cycle later, so the table is read only after a short wait.
        CTRL_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          if (settle_r == ($clog2(MEM_SETTLE + 1))'(MEM_SETTLE)) begin
            wr_wait_r <= i_wr_busy & ~i_wr_free;
            phase_r   <= CTRL_WRITES;
          end
        end

        CTRL_WRITES: begin
          if (walk_end) begin
            done_r  <= 1'b1;
            phase_r <= CTRL_IDLE;
          end
        end

        default: phase_r <= CTRL_IDLE;
      endcase
    end
  end

  // Track the CAR window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_live_r  <= 1'b0;
      lock_mask_r <= '0;
      car_ways_r  <= '0;
    end else begin
      if (launch && launch_car && car_cmd_r.kind == WCMD_CAR_ENTER) begin
        car_ways_r  <= car_cmd_r.car_ways;
        lock_mask_r <= way_mask_t'((LOCK_W'(1) << car_cmd_r.car_ways) - 1'b1);
      end

      if (walk_end && walk_car_r) begin
        if (walk_cmd_r.kind == WCMD_CAR_ENTER) begin
          car_live_r <= 1'b1;
        end else begin
          lock_mask_r <= '0;
        end
      end

      // End the window at the exit request; a keep exit also unlocks at once
      if (i_req.car_exit) begin
        car_live_r <= 1'b0;
        if (keep_exit) begin
          lock_mask_r <= '0;
        end
      end
    end
  end

  assign o_walk_start = walk_start_r;
  assign o_walk_cmd   = walk_cmd_r;

  always_comb begin
    o_status            = '0;
    o_status.maint_busy = maint_pend_r || ((phase_r != CTRL_IDLE) && !walk_car_r);
    o_status.car_busy   = car_pend_r || ((phase_r != CTRL_IDLE) && walk_car_r);
    o_status.car_live   = car_live_r;
    o_status.done       = done_r;
    o_status.lock_mask  = lock_mask_r;
    o_status.noretain   = phase_r != CTRL_IDLE;
  end

`ifndef SYNTHESIS
  a_walk_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_walk_start |-> (i_walk_busy & o_walk_start) == '0);

  // Retentions stop in the cycle a walk starts
  a_noretain_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_walk_start |-> o_status.noretain);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_walk_done & ~walk_left_r) == '0);

  a_one_maint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req.maint_start |-> !o_status.maint_busy);

  a_car_request_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req.car_enter |-> !car_live_r && !o_status.car_busy) and
      (i_req.car_exit |-> car_live_r && !o_status.car_busy && !i_req.car_enter));

  a_walkers_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == CTRL_IDLE |-> (i_walk_busy & slice_enable) == '0 || |walk_start_r);
`endif

endmodule
