// Set-cooperation unit testbench

module pt_sc_tb;
  timeunit 1ns; timeprecision 100ps;

  import pt_pkg::*;

  localparam int NUM_RD = 1 + SCT_K;
  localparam int SWEEP_CYCLES = NUM_SETS / SCAN_PER_CYCLE;
  localparam int PUBLISH_WINDOW = 16;
  localparam int FREE_WINDOW = 4;
  localparam int BACKOFF_BOUND = 64;
  localparam int HANG_CYCLES = 2000;

  // Clock, reset and run state
  logic  clk = 1'b0;
  logic  rst_n;
  int    seed;
  string test;
  int    cycles;
  int    errors;
  int    cycle;
  typedef longint unsigned u64_t;
  u64_t rng_state;

  always #5 clk = ~clk;

  // Draw a number below n
  function automatic int rnd(input int n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (n <= 0) ? 0 : int'(rng_state % u64_t'(n));
  endfunction

  function automatic bit pct(input int percent);
    return rnd(100) < percent;
  endfunction

  function automatic int arg_or(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // ------------------------------------------------------------------------------------------
  // Devices under test
  // ------------------------------------------------------------------------------------------

  logic      [ALPHA_W-1:0] alpha;
  logic                    upd_valid;
  set_t                    upd_set;
  logic                    upd_up;
  pressure_t               upd_base;
  set_t      [ NUM_RD-1:0] rd_set;
  pressure_t [ NUM_RD-1:0] rd_p;
  sc_sweep_t               sweep;
  logic                    sweep_valid;
  pressure_t [  SCT_K-1:0] low_p;
  logic      [  SCT_K-1:0] low_dest;

  pt_sc_pressure #(
    .NUM_RD(NUM_RD)
  ) u_pressure (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_alpha      (alpha),
    .i_upd_valid  (upd_valid),
    .i_upd_set    (upd_set),
    .i_upd_base   (upd_base),
    .i_upd_up     (upd_up),
    .i_rd_set     (rd_set),
    .o_rd_p       (rd_p),
    .o_sweep      (sweep),
    .o_sweep_valid(sweep_valid),
    .o_low_p      (low_p),
    .o_low_dest   (low_dest)
  );

  logic                     d_enable;
  logic         [      2:0] d_limit;
  set_t                     d_src_set;
  pressure_t                d_src_p;
  logic                     d_victim_valid;
  logic                     d_victim_retained;
  sct_row_t                 d_row;
  pressure_t    [SCT_K-1:0] d_dest_p;
  sc_sweep_t                d_sweep;
  logic                     d_sweep_valid;
  pressure_t    [SCT_K-1:0] d_low_p;
  logic         [SCT_K-1:0] d_low_dest;
  logic                     d_room;
  sc_decision_t             d_out;

  pt_sc_decide u_decide (
    .i_enable         (d_enable),
    .i_limit          (d_limit),
    .i_src_set        (d_src_set),
    .i_src_p          (d_src_p),
    .i_victim_valid   (d_victim_valid),
    .i_victim_retained(d_victim_retained),
    .i_row            (d_row),
    .i_dest_p         (d_dest_p),
    .i_sweep          (d_sweep),
    .i_sweep_valid    (d_sweep_valid),
    .i_low_dest       (d_low_dest),
    .i_retq_room      (d_room),
    .o_decision       (d_out)
  );

  // Flag the driven low sets that are destinations under the driven thresholds, as the
  // pressure array does
  always_comb begin
    for (int m = 0; m < SCT_K; m++) begin
      d_low_dest[m] = 64 * int'(d_low_p[m]) < int'(d_sweep.lpt64);
    end
  end

  logic                        push_valid;
  retq_push_t                  push;
  logic                        room;
  logic       [    RETQ_W-1:0] push_idx;
  logic                        data_valid;
  dres_t                       data;
  logic       [RETQ_DEPTH-1:0] cam_valid;
  line_addr_t [RETQ_DEPTH-1:0] cam_addr;
  logic       [RETQ_DEPTH-1:0] resv_valid;
  set_t       [RETQ_DEPTH-1:0] resv_set;
  way_t       [RETQ_DEPTH-1:0] resv_way;
  logic       [RETQ_DEPTH-1:0] victim_valid;
  line_addr_t [RETQ_DEPTH-1:0] victim_addr;
  logic                        pass_valid;
  logic                        pass_ready;
  retq_pass_t                  pass;
  logic                        res_valid;
  mres_t                       res;
  logic                        wb_valid;
  logic                        wb_ready;
  wb_entry_t                   wb;
  logic                        empty;

  pt_retq u_retq (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_push_valid  (push_valid),
    .i_push        (push),
    .o_room        (room),
    .o_push_idx    (push_idx),
    .i_data_valid  (data_valid),
    .i_data        (data),
    .o_cam_valid   (cam_valid),
    .o_cam_addr    (cam_addr),
    .o_resv_valid  (resv_valid),
    .o_resv_set    (resv_set),
    .o_resv_way    (resv_way),
    .o_victim_valid(victim_valid),
    .o_victim_addr (victim_addr),
    .o_pass_valid  (pass_valid),
    .i_pass_ready  (pass_ready),
    .o_pass        (pass),
    .i_res_valid   (res_valid),
    .i_res         (res),
    .o_wb_valid    (wb_valid),
    .i_wb_ready    (wb_ready),
    .o_wb          (wb),
    .o_empty       (empty)
  );

  // Put every input at rest
  task automatic idle_inputs();
    alpha             = ALPHA_RESET;
    upd_valid         = 1'b0;
    upd_set           = '0;
    upd_base          = '0;
    upd_up            = 1'b0;
    rd_set            = '0;
    d_enable          = 1'b0;
    d_limit           = '0;
    d_src_set         = '0;
    d_src_p           = '0;
    d_victim_valid    = 1'b0;
    d_victim_retained = 1'b0;
    d_row             = '0;
    d_dest_p          = '0;
    d_sweep           = '0;
    d_sweep_valid     = 1'b0;
    d_low_p           = '0;
    d_room            = 1'b0;
    push_valid        = 1'b0;
    push              = '0;
    data_valid        = 1'b0;
    data              = '0;
    pass_ready        = 1'b0;
    res_valid         = 1'b0;
    res               = '0;
    wb_ready          = 1'b0;
  endtask

  // Hold reset for a few cycles and release it at a falling edge
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (sweep_valid || !empty || pass_valid || wb_valid || !room) begin
      fail("outputs not at rest in reset");
    end
    rst_n = 1'b1;
  endtask

  // ------------------------------------------------------------------------------------------
  // Pressure: model of the counters, the sweep and the thresholds
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    pressure_t           min;
    pressure_t           max;
    logic [THRESH_W-1:0] hpt64;
    logic [THRESH_W-1:0] lpt64;
    set_t [SCT_K-1:0]    low;
  } exp_sweep_t;

  pressure_t  m_count        [NUM_SETS];
  pressure_t  m_snap         [NUM_SETS];
  exp_sweep_t m_sweeps       [       $];
  int         m_edge;
  int         pool_size;
  set_t       pool           [      ];
  int         alpha_mode;
  int         p_upd_pct;
  int         p_up_pct;
  int         sweeps_checked;
  bit         m_pend_valid;
  set_t       m_pend_set;
  pressure_t  m_pend_old;

  function automatic void pressure_model_reset();
    foreach (m_count[s]) m_count[s] = '0;
    m_pend_valid = 1'b0;
    m_sweeps.delete();
    m_edge = 0;
  endfunction

  function automatic exp_sweep_t model_sweep(input int alpha_value);
    exp_sweep_t result;
    int         lo;
    int         hi;
    bit         taken  [NUM_SETS];
    lo = 15;
    hi = 0;
    foreach (m_snap[s]) begin
      if (m_snap[s] < lo) lo = m_snap[s];
      if (m_snap[s] > hi) hi = m_snap[s];
    end
    for (int k = 0; k < SCT_K; k++) begin
      int best;
      best = -1;
      for (int s = 0; s < NUM_SETS; s++) begin
        if (!taken[s] && ((best < 0) || (m_snap[s] < m_snap[best]))) best = s;
      end
      taken[best]   = 1'b1;
      result.low[k] = set_t'(best);
    end
    result.min   = pressure_t'(lo);
    result.max   = pressure_t'(hi);
    result.hpt64 = THRESH_W'(64 * hi - alpha_value * (hi - lo));
    result.lpt64 = THRESH_W'(64 * lo + alpha_value * (hi - lo));
    return result;
  endfunction

  function automatic bit sweep_is(input exp_sweep_t expected);
    return sweep_valid && (sweep.min == expected.min) && (sweep.max == expected.max) &&
        (sweep.hpt64 == expected.hpt64) && (sweep.lpt64 == expected.lpt64) &&
        (sweep.low_set == expected.low);
  endfunction

  function automatic string sweep_text(input exp_sweep_t expected);
    return $sformatf(
        "min %0d max %0d hpt64 %0d lpt64 %0d low %0d %0d %0d %0d",
        expected.min,
        expected.max,
        expected.hpt64,
        expected.lpt64,
        expected.low[0],
        expected.low[1],
        expected.low[2],
        expected.low[3]
    );
  endfunction

  // Check the published sweep. Sweep n ends at edge 64n+63 and must be visible within
  // PUBLISH_WINDOW edges; before that the previous sweep (or none) is shown.
  task automatic check_sweep();
    int         last;
    int         n;
    int         since;
    exp_sweep_t dut;
    last = m_edge - 1;
    dut  = {sweep.min, sweep.max, sweep.hpt64, sweep.lpt64, sweep.low_set};
    if (last < SWEEP_CYCLES - 1) begin
      if (sweep_valid) fail("sweep valid before the first sweep ended");
      return;
    end
    n     = (last - (SWEEP_CYCLES - 1)) / SWEEP_CYCLES;
    since = last - (SWEEP_CYCLES * n + SWEEP_CYCLES - 1);
    if (since >= PUBLISH_WINDOW) begin
      if (!sweep_is(m_sweeps[n])) begin
        fail($sformatf(
             "sweep %0d: got %s valid %0d, expected %s",
             n,
             sweep_text(
                 dut
             ),
             sweep_valid,
             sweep_text(
                 m_sweeps[n]
             )
             ));
      end else if (since == PUBLISH_WINDOW) begin
        sweeps_checked++;
      end
    end else if (n == 0) begin
      if (sweep_valid && !sweep_is(m_sweeps[0])) fail("first sweep published wrong");
    end else if (!sweep_is(m_sweeps[n]) && !sweep_is(m_sweeps[n-1])) begin
      fail($sformatf("sweep %0d in publication: got %s", n, sweep_text(dut)));
    end
  endtask

  // One cycle: drive an update, check the read ports, the sweep and the low-set pressures
  // against the model, then step the model as the rising edge will
  task automatic pressure_cycle(input bit do_upd, input set_t set, input bit up);
    int batch;
    upd_valid = do_upd;
    upd_set   = set;
    // The pipeline gives the updated counter's current value with the update
    upd_base  = m_count[set];
    upd_up    = up;
    for (int r = 0; r < NUM_RD; r++) rd_set[r] = set_t'(rnd(NUM_SETS));
    if (pct(20)) rd_set[0] = set;
    #1;

    // The read ports show the counters as written: the last cycle's update is still pending
    for (int r = 0; r < NUM_RD; r++) begin
      pressure_t written;
      written = (m_pend_valid && (rd_set[r] == m_pend_set)) ? m_pend_old : m_count[rd_set[r]];
      if (rd_p[r] != written) begin
        fail($sformatf(
             "read port %0d set %0d: got %0d, expected %0d",
             r,
             rd_set[r],
             rd_p[r],
             written
             ));
      end
    end
    check_sweep();
    if (sweep_valid) begin
      for (int k = 0; k < SCT_K; k++) begin
        if (low_p[k] != m_count[sweep.low_set[k]]) begin
          fail($sformatf(
               "low set %0d (set %0d): pressure %0d, expected %0d",
               k,
               sweep.low_set[k],
               low_p[k],
               m_count[sweep.low_set[k]]
               ));
        end
        if (low_dest[k] != (64 * int'(m_count[sweep.low_set[k]]) < int'(sweep.lpt64))) begin
          fail($sformatf(
               "low set %0d (set %0d): destination flag %0d at pressure %0d, lpt64 %0d",
               k,
               sweep.low_set[k],
               low_dest[k],
               m_count[sweep.low_set[k]],
               sweep.lpt64
               ));
        end
      end
    end

    batch = m_edge % SWEEP_CYCLES;
    for (int l = 0; l < SCAN_PER_CYCLE; l++) begin
      m_snap[batch*SCAN_PER_CYCLE+l] = m_count[batch*SCAN_PER_CYCLE+l];
    end
    m_pend_valid = do_upd;
    m_pend_set   = set;
    m_pend_old   = m_count[set];
    if (do_upd) begin
      if (up && (m_count[set] != 15)) m_count[set] = m_count[set] + 1;
      if (!up && (m_count[set] != 0)) m_count[set] = m_count[set] - 1;
    end

    if (batch == SWEEP_CYCLES - 1) m_sweeps.push_back(model_sweep(int'(alpha)));
    m_edge++;
    @(negedge clk);
    cycle++;
  endtask

  task automatic pressure_idle(input int count);
    repeat (count) pressure_cycle(1'b0, '0, 1'b0);
  endtask

  // Change alpha in the middle of a sweep, so that every sweep uses one value
  task automatic pressure_alpha_step();
    if ((m_edge % SWEEP_CYCLES) != SWEEP_CYCLES / 2) return;
    unique case (alpha_mode)
      1:       alpha = ALPHA_W'(rnd(64));
      2:       alpha = (alpha == '0) ? '1 : '0;
      default: ;
    endcase
  endtask

  task automatic pressure_random();
    int reset_at;
    pool_size  = arg_or("pool", NUM_SETS);
    alpha_mode = arg_or("alpha_mode", 1);
    p_upd_pct  = arg_or("upd_pct", 90);
    p_up_pct   = arg_or("up_pct", 55);
    reset_at   = arg_or("reset_at", -1);
    alpha      = ALPHA_W'(arg_or("alpha", rnd(64)));
    pool       = new[pool_size];
    foreach (pool[i]) pool[i] = set_t'((pool_size == NUM_SETS) ? i : rnd(NUM_SETS));
    $display("pressure: %0d cycles, pool %0d, alpha mode %0d", cycles, pool_size, alpha_mode);
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("pressure: reset at cycle %0d", c);
        upd_valid = 1'b0;
        rst_n     = 1'b0;
        repeat (3) @(negedge clk);
        #1;
        if (sweep_valid) fail("sweep valid in reset");
        rst_n = 1'b1;
        pressure_model_reset();
        // Update a counter in the first cycle after reset
        pressure_cycle(1'b1, pool[rnd(pool_size)], 1'b1);
      end
      pressure_alpha_step();
      // Drift the pressure: hot sets climb, others fall, with phases of mostly one direction
      if (((c / 3000) % 3) == 2) begin
        pressure_cycle(pct(p_upd_pct), pool[rnd(pool_size)], pct(100 - p_up_pct));
      end else begin
        pressure_cycle(pct(p_upd_pct), pool[rnd(pool_size)], pct(p_up_pct));
      end
      if ((c % 5000) == 4999) begin
        $display("pressure: cycle %0d, %0d sweeps checked, %0d errors", c + 1, sweeps_checked,
                 errors);
      end
    end
    pressure_idle(2 * SWEEP_CYCLES);
    if (sweeps_checked < cycles / SWEEP_CYCLES - 4) fail("too few sweeps checked");
  endtask

  // Expect a published sweep whose values are written out from the specification
  task automatic expect_sweep(input string name, input exp_sweep_t expected);
    if (!sweep_is(expected)) begin
      fail($sformatf(
           "%s: got %s, expected %s",
           name,
           sweep_text(
               {sweep.min, sweep.max, sweep.hpt64, sweep.lpt64, sweep.low_set}
           ),
           sweep_text(
               expected
           )
           ));
    end else begin
      $display("pressure: %s ok (%s)", name, sweep_text(expected));
    end
  endtask

  task automatic pressure_directed();
    $display("pressure: directed cases");
    alpha_mode = 0;
    alpha      = 6'd63;

    // Before the first sweep nothing is valid
    pressure_idle(SWEEP_CYCLES - 1);
    if (sweep_valid) fail("sweep valid before 64 cycles");
    pressure_idle(3 * SWEEP_CYCLES);
    expect_sweep("all zero, alpha 63",
                 '{min: 0, max: 0, hpt64: 0, lpt64: 0, low: '{3, 2, 1, 0}});

    // Equal pressure everywhere: no set is a source or a destination
    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < NUM_SETS; s++) pressure_cycle(1'b1, set_t'(s), 1'b1);
    end
    pressure_idle(3 * SWEEP_CYCLES);
    expect_sweep("all equal at 3, alpha 63",
                 '{min: 3, max: 3, hpt64: 192, lpt64: 192, low: '{3, 2, 1, 0}});
    alpha = 6'd0;
    pressure_idle(3 * SWEEP_CYCLES);
    expect_sweep("all equal at 3, alpha 0",
                 '{min: 3, max: 3, hpt64: 192, lpt64: 192, low: '{3, 2, 1, 0}});

    // Saturate one set at 15 and drain two to 0
    for (int i = 0; i < 20; i++) pressure_cycle(1'b1, 9'd7, 1'b1);
    for (int i = 0; i < 6; i++) pressure_cycle(1'b1, 9'd300, 1'b0);
    for (int i = 0; i < 6; i++) pressure_cycle(1'b1, 9'd12, 1'b0);
    pressure_idle(3 * SWEEP_CYCLES);
    expect_sweep("spread 0 to 15, alpha 0",
                 '{min: 0, max: 15, hpt64: 960, lpt64: 0, low: '{1, 0, 300, 12}});
    alpha = 6'd63;
    pressure_idle(3 * SWEEP_CYCLES);
    expect_sweep("spread 0 to 15, alpha 63",
                 '{min: 0, max: 15, hpt64: 15, lpt64: 945, low: '{1, 0, 300, 12}});
    alpha = 6'd13;
    pressure_idle(3 * SWEEP_CYCLES);
    expect_sweep("spread 0 to 15, alpha 13",
                 '{min: 0, max: 15, hpt64: 765, lpt64: 195, low: '{1, 0, 300, 12}});

    // A low set that is raised after the sweep is followed by its pressure output
    for (int i = 0; i < 5; i++) pressure_cycle(1'b1, 9'd12, 1'b1);
    if (low_p[0] != 4'd5) fail($sformatf("low set 12 pressure %0d, expected 5", low_p[0]));
    pressure_idle(3 * SWEEP_CYCLES);
    expect_sweep("set 12 raised",
                 '{min: 0, max: 15, hpt64: 765, lpt64: 195, low: '{2, 1, 0, 300}});
  endtask

  // ------------------------------------------------------------------------------------------
  // Decision: model of the five steps
  // ------------------------------------------------------------------------------------------

  function automatic sc_decision_t model_decide();
    sc_decision_t none;
    sc_decision_t result;
    int           limit;
    int           best;
    int           free_slot;
    int           pick;
    none  = '0;
    limit = (d_limit > 3'd4) ? 4 : int'(d_limit);

    // Step 1: retention on, victim valid and not retained, a completed sweep, s a source
    if (!d_enable || !d_victim_valid || d_victim_retained || !d_sweep_valid) return none;
    if (!(64 * int'(d_src_p) > int'(d_sweep.hpt64))) return none;

    // Step 2: the lowest-pressure usable pointer below the limit, if it is a destination
    best = -1;
    for (int k = 0; k < limit; k++) begin
      if (d_row[k].valid && (d_row[k].count < 5'(SCT_COUNT_MAX))) begin
        if ((best < 0) || (d_dest_p[k] < d_dest_p[best])) best = k;
      end
    end
    if ((best >= 0) && (64 * int'(d_dest_p[best]) < int'(d_sweep.lpt64))) begin
      result = '{retain: 1'b1, new_ptr: 1'b0, slot: 2'(best), dest: d_row[best].dest};
    end else begin
      // Step 3: a free slot below the limit and the first qualifying low set
      free_slot = -1;
      for (int k = limit - 1; k >= 0; k--) begin
        if (!d_row[k].valid) free_slot = k;
      end
      if (free_slot < 0) return none;
      pick = -1;
      for (int m = SCT_K - 1; m >= 0; m--) begin
        bit is_dest;
        is_dest = 1'b0;
        for (int k = 0; k < SCT_K; k++) begin
          if (d_row[k].valid && (d_row[k].dest == d_sweep.low_set[m])) is_dest = 1'b1;
        end
        if ((d_sweep.low_set[m] != d_src_set) && !is_dest &&
            (64 * int'(d_low_p[m]) < int'(d_sweep.lpt64))) begin
          pick = m;
        end
      end
      if (pick < 0) return none;
      result = '{retain: 1'b1, new_ptr: 1'b1, slot: 2'(free_slot), dest: d_sweep.low_set[pick]};
    end

    // Step 4: room in the retention queue
    if (!d_room) return none;
    return result;
  endfunction

  int decide_checked;
  int decide_retained;
  int decide_new;

  task automatic decide_check(input string name);
    sc_decision_t expected;
    #1;
    expected = model_decide();
    decide_checked++;
    if (expected.retain) begin
      decide_retained++;
      if (expected.new_ptr) decide_new++;
    end
    if ((d_out.retain != expected.retain) ||
        (expected.retain && ((d_out.new_ptr != expected.new_ptr) ||
                             (d_out.slot != expected.slot) || (d_out.dest != expected.dest)))) begin
      fail($sformatf(
           "%s: decision retain %0d new %0d slot %0d dest %0d, expected %0d %0d %0d %0d",
           name,
           d_out.retain,
           d_out.new_ptr,
           d_out.slot,
           d_out.dest,
           expected.retain,
           expected.new_ptr,
           expected.slot,
           expected.dest
           ));
    end
  endtask

  // Expect a decision written out from the specification, and check the model agrees
  task automatic decide_expect(input string name, input bit retain, input bit new_ptr,
                               input int slot, input int dest);
    decide_check(name);
    if ((d_out.retain != retain) || (retain && ((d_out.new_ptr != new_ptr) ||
        (int'(d_out.slot) != slot) || (int'(d_out.dest) != dest)))) begin
      fail($sformatf(
           "%s: got retain %0d new %0d slot %0d dest %0d, expected %0d %0d %0d %0d",
           name,
           d_out.retain,
           d_out.new_ptr,
           d_out.slot,
           d_out.dest,
           retain,
           new_ptr,
           slot,
           dest
           ));
    end else begin
      $display("decide: %s ok", name);
    end
  endtask

  // Set thresholds from min, max and alpha as the specification computes them
  function automatic void decide_sweep(input int lo, input int hi, input int alpha_value);
    d_sweep.min   = pressure_t'(lo);
    d_sweep.max   = pressure_t'(hi);
    d_sweep.hpt64 = THRESH_W'(64 * hi - alpha_value * (hi - lo));
    d_sweep.lpt64 = THRESH_W'(64 * lo + alpha_value * (hi - lo));
  endfunction

  function automatic pressure_t near(input int base, input int spread);
    int value;
    value = base + rnd(spread + 1) - spread / 2;
    if (value < 0) value = 0;
    if (value > 15) value = 15;
    return pressure_t'(value);
  endfunction

  function automatic void decide_random();
    set_t candidates  [10];
    int   lo;
    int   hi;
    int   alpha_value;
    lo = rnd(16);
    hi = lo + rnd(16 - lo);
    unique case (rnd(
        4
    ))
      0:       alpha_value = 0;
      1:       alpha_value = 63;
      default: alpha_value = rnd(64);
    endcase
    decide_sweep(lo, hi, alpha_value);
    d_sweep_valid     = pct(95);
    d_enable          = pct(92);
    d_victim_valid    = pct(92);
    d_victim_retained = pct(8);
    d_room            = pct(85);
    d_limit           = 3'(rnd(5));
    d_src_set         = set_t'(rnd(NUM_SETS));
    d_src_p           = pct(60) ? near(hi, 2) : pressure_t'(rnd(16));
    candidates[0]     = d_src_set;
    for (int i = 1; i < 10; i++) candidates[i] = set_t'(rnd(NUM_SETS));

    // Four distinct lowest sets, sometimes including s or destinations of s
    for (int m = 0; m < SCT_K; m++) begin
      bit unique_set;
      do begin
        d_sweep.low_set[m] = pct(70) ? candidates[rnd(10)] : set_t'(rnd(NUM_SETS));
        unique_set         = 1'b1;
        for (int j = 0; j < m; j++) unique_set &= d_sweep.low_set[j] != d_sweep.low_set[m];
      end while (!unique_set);
      d_low_p[m] = pct(70) ? near(lo, 3) : pressure_t'(rnd(16));
    end

    // Pointers with distinct destinations; counts often at or near the maximum
    for (int k = 0; k < SCT_K; k++) begin
      bit unique_set;
      d_row[k].valid = pct(55);
      do begin
        d_row[k].dest = candidates[1+rnd(9)];
        unique_set    = 1'b1;
        for (int j = 0; j < k; j++) begin
          unique_set &= !(d_row[j].valid && d_row[k].valid && (d_row[j].dest == d_row[k].dest));
        end
      end while (!unique_set);
      unique case (rnd(
          4
      ))
        0:       d_row[k].count = 5'(SCT_COUNT_MAX);
        1:       d_row[k].count = 5'(SCT_COUNT_MAX - 1);
        default: d_row[k].count = 5'(1 + rnd(SCT_COUNT_MAX));
      endcase
      if (!d_row[k].valid) d_row[k].count = pct(80) ? '0 : d_row[k].count;
      d_dest_p[k] = pct(60) ? near(lo, 4) : pressure_t'(rnd(16));
    end
    // Keep equal pressures common, to exercise the slot tie-break
    if (pct(25)) d_dest_p[rnd(SCT_K)] = d_dest_p[rnd(SCT_K)];
  endfunction

  // Fill per-slot and per-low-set values, index 0 first
  function automatic void dest_p(input int p0, input int p1, input int p2, input int p3);
    d_dest_p[0] = pressure_t'(p0);
    d_dest_p[1] = pressure_t'(p1);
    d_dest_p[2] = pressure_t'(p2);
    d_dest_p[3] = pressure_t'(p3);
  endfunction

  function automatic void low_sets(input int s0, input int s1, input int s2, input int s3);
    d_sweep.low_set[0] = set_t'(s0);
    d_sweep.low_set[1] = set_t'(s1);
    d_sweep.low_set[2] = set_t'(s2);
    d_sweep.low_set[3] = set_t'(s3);
  endfunction

  function automatic void low_pressures(input int p0, input int p1, input int p2, input int p3);
    d_low_p[0] = pressure_t'(p0);
    d_low_p[1] = pressure_t'(p1);
    d_low_p[2] = pressure_t'(p2);
    d_low_p[3] = pressure_t'(p3);
  endfunction

  function automatic sct_slot_t pointer(input int dest, input int count);
    sct_slot_t slot;
    slot.valid = 1'b1;
    slot.dest  = set_t'(dest);
    slot.count = sct_count_t'(count);
    return slot;
  endfunction

  // Retention on, an eligible victim of set 100 at pressure 15, room, limit 4, an empty row,
  // min 0, max 15 and alpha 13 (hpt64 765, lpt64 195: a source has p >= 12, a destination
  // p <= 3), and low sets 10 to 13 at pressure 0
  function automatic void decide_base();
    d_enable          = 1'b1;
    d_victim_valid    = 1'b1;
    d_victim_retained = 1'b0;
    d_sweep_valid     = 1'b1;
    d_room            = 1'b1;
    d_limit           = 3'd4;
    decide_sweep(0, 15, 13);
    d_src_set = 9'd100;
    d_src_p   = 4'd15;
    d_row     = '0;
    dest_p(0, 0, 0, 0);
    low_sets(10, 11, 12, 13);
    low_pressures(0, 0, 0, 0);
  endfunction

  task automatic decide_directed();
    decide_base();
    decide_expect("empty row takes low set 0 in slot 0", 1, 1, 0, 10);
    d_src_p = 4'd11;
    decide_expect("p(s) 11 is not a source", 0, 0, 0, 0);
    d_src_p = 4'd12;
    decide_expect("p(s) 12 is a source", 1, 1, 0, 10);
    d_victim_retained = 1'b1;
    decide_expect("retained victim", 0, 0, 0, 0);
    decide_base();
    d_victim_valid = 1'b0;
    decide_expect("invalid victim", 0, 0, 0, 0);
    decide_base();
    d_enable = 1'b0;
    decide_expect("retention off", 0, 0, 0, 0);
    decide_base();
    d_sweep_valid = 1'b0;
    decide_expect("no sweep yet", 0, 0, 0, 0);
    decide_base();
    d_room = 1'b0;
    decide_expect("queue full", 0, 0, 0, 0);

    // All pressures equal: nothing is a source
    decide_base();
    decide_sweep(7, 7, 63);
    d_src_p = 4'd7;
    low_pressures(7, 7, 7, 7);
    decide_expect("all pressures equal", 0, 0, 0, 0);

    // Alpha 0: a source needs p(s) above max, which cannot happen
    decide_base();
    decide_sweep(0, 15, 0);
    decide_expect("alpha 0", 0, 0, 0, 0);

    // Alpha 63: hpt64 15 and lpt64 945, so p 1 is a source and p 14 a destination
    decide_base();
    decide_sweep(0, 15, 63);
    d_src_p = 4'd1;
    low_pressures(15, 15, 14, 15);
    decide_expect("alpha 63", 1, 1, 0, 12);
    low_pressures(15, 15, 15, 15);
    decide_expect("alpha 63, p 15 is no destination", 0, 0, 0, 0);

    // Existing pointers: the lowest destination pressure, lower slot on a tie
    decide_base();
    d_row[0] = pointer(200, 3);
    d_row[1] = pointer(201, 3);
    d_row[2] = pointer(202, 3);
    dest_p(2, 1, 1, 0);
    decide_expect("pointer tie goes to the lower slot", 1, 0, 1, 201);
    dest_p(4, 4, 4, 0);
    decide_expect("best pointer not a destination, new pointer in slot 3", 1, 1, 3, 10);
    d_limit = 3'd3;
    decide_expect("best pointer not a destination, no free slot below 3", 0, 0, 0, 0);

    // Limit 0 to 4 with pointers at and above the limit
    for (int limit = 0; limit <= 4; limit++) begin
      decide_base();
      d_limit  = 3'(limit);
      d_row[2] = pointer(10, 5);
      d_row[3] = pointer(300, 5);
      dest_p(0, 0, 3, 3);
      unique case (limit)
        0:       decide_expect("limit 0", 0, 0, 0, 0);
        1:       decide_expect("limit 1, low set 10 already a destination", 1, 1, 0, 11);
        2:       decide_expect("limit 2", 1, 1, 0, 11);
        3:       decide_expect("limit 3 uses slot 2", 1, 0, 2, 10);
        default: decide_expect("limit 4, tie to slot 2", 1, 0, 2, 10);
      endcase
    end

    // Counts at 18 take no more lines
    decide_base();
    d_row[0] = pointer(200, 18);
    d_row[1] = pointer(201, 17);
    dest_p(0, 2, 0, 0);
    decide_expect("slot at 18 skipped", 1, 0, 1, 201);
    d_row[1].count = 5'd18;
    decide_expect("all pointers at 18, new pointer", 1, 1, 2, 10);

    // A low set that stopped being a destination since the sweep, and a low set that is s
    decide_base();
    low_pressures(9, 0, 0, 0);
    decide_expect("low set 0 no longer a destination", 1, 1, 0, 11);
    d_sweep.low_set[1] = d_src_set;
    decide_expect("low set 1 is s", 1, 1, 0, 12);
    low_pressures(4, 4, 4, 4);
    decide_expect("no low set is a destination", 0, 0, 0, 0);
    decide_base();
    d_row[3] = pointer(10, 1);
    d_limit  = 3'd3;
    decide_expect("pointer above the limit still blocks its destination", 1, 1, 0, 11);

    // A stale destination in a free slot does not block the low set
    decide_base();
    d_row[0].dest = 9'd10;
    decide_expect("free slot with a stale destination", 1, 1, 0, 10);
  endtask

  task automatic decide_vectors();
    int vectors;
    vectors = arg_or("vectors", 100000);
    $display("decide: %0d random vectors", vectors);
    for (int v = 0; v < vectors; v++) begin
      decide_random();
      decide_check($sformatf("vector %0d", v));
      if ((v % 25000) == 24999) begin
        $display("decide: %0d vectors, %0d retained (%0d new pointers), %0d errors", v + 1,
                 decide_retained, decide_new, errors);
      end
    end
    if ((decide_retained < vectors / 50) || (decide_new < vectors / 200)) begin
      fail("too few retentions in the random vectors");
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Pointer arithmetic: the package functions against a model of one row
  // ------------------------------------------------------------------------------------------

  int sct_checked;

  // A consistent row: distinct destinations, counts 1 to 18 in valid slots, 0 in free ones
  function automatic sct_row_t random_row();
    sct_row_t row;
    for (int k = 0; k < SCT_K; k++) begin
      bit unique_set;
      row[k].valid = pct(60);
      do begin
        row[k].dest = set_t'(rnd(12));
        unique_set  = 1'b1;
        for (int j = 0; j < k; j++) unique_set &= row[j].dest != row[k].dest;
      end while (!unique_set);
      unique case (rnd(
          4
      ))
        0:       row[k].count = sct_count_t'(1);
        1:       row[k].count = sct_count_t'(SCT_COUNT_MAX);
        default: row[k].count = sct_count_t'(1 + rnd(SCT_COUNT_MAX));
      endcase
      if (!row[k].valid) row[k].count = '0;
    end
    return row;
  endfunction

  // Expected row after one read-modify-write: add one line to slot (a new pointer to dest
  // when new_ptr is set) and remove one line held in dec_dest
  function automatic sct_row_t model_rmw(input sct_row_t row, input bit inc, input int slot,
                                         input bit new_ptr, input set_t dest, input bit dec,
                                         input set_t dec_dest);
    int       counts [SCT_K];
    bit       valid  [SCT_K];
    sct_row_t result;
    result = row;
    for (int k = 0; k < SCT_K; k++) begin
      counts[k] = row[k].valid ? int'(row[k].count) : 0;
      valid[k]  = row[k].valid;
    end
    if (inc && new_ptr) begin
      result[slot].dest = dest;
      counts[slot]      = 1;
      valid[slot]       = 1'b1;
    end else if (inc) begin
      counts[slot]++;
    end
    if (dec) begin
      for (int k = 0; k < SCT_K; k++) begin
        if (valid[k] && (result[k].dest == dec_dest)) counts[k]--;
      end
    end
    for (int k = 0; k < SCT_K; k++) begin
      result[k].valid = valid[k] && (counts[k] > 0);
      result[k].count = sct_count_t'(result[k].valid ? counts[k] : 0);
    end
    return result;
  endfunction

  task automatic sct_expect(input string name, input sct_row_t got, input sct_row_t expected);
    sct_checked++;
    for (int k = 0; k < SCT_K; k++) begin
      if ((got[k].valid != expected[k].valid) ||
          (expected[k].valid && ((got[k].dest != expected[k].dest) ||
                                 (got[k].count != expected[k].count)))) begin
        fail($sformatf(
             "%s: slot %0d valid %0d dest %0d count %0d, expected %0d %0d %0d",
             name,
             k,
             got[k].valid,
             got[k].dest,
             got[k].count,
             expected[k].valid,
             expected[k].dest,
             expected[k].count
             ));
      end
    end
  endtask

  task automatic sct_test();
    int       trials;
    sct_row_t row;
    sct_row_t got;
    trials = arg_or("vectors", 100000);
    $display("sct: directed cases");

    // A pointer at one, decremented and picked in the same write, stays valid at one
    row    = '0;
    row[2] = pointer(40, 1);
    got    = pt_sc_pkg::sct_update(row, 1'b1, 2'd2, 1'b0, 9'd0, 1'b1, 9'd40);
    sct_expect("decrement and increment of a pointer at 1", got, row);
    got = pt_sc_pkg::sct_inc(pt_sc_pkg::sct_dec(row, 9'd40), 2'd2, 1'b0, 9'd0);
    sct_expect("increment of a pointer just freed", got, row);

    // The count runs from 18 down to 0 and the pointer is freed only at 0
    row[2] = pointer(40, 18);
    for (int count = 17; count >= 0; count--) begin
      row = pt_sc_pkg::sct_dec(row, 9'd40);
      if ((row[2].valid != (count != 0)) || (row[2].valid && (row[2].count != 5'(count)))) begin
        fail($sformatf(
             "countdown: valid %0d count %0d, expected count %0d", row[2].valid, row[2].count, count
             ));
      end
    end

    // A new pointer in a slot that holds a stale destination
    row         = '0;
    row[0]      = pointer(40, 3);
    row[1].dest = 9'd40;
    got         = pt_sc_pkg::sct_inc(row, 2'd1, 1'b1, 9'd41);
    sct_expect("new pointer over a stale destination", got, model_rmw(
               row, 1'b1, 1, 1'b1, 9'd41, 1'b0, 9'd0));

    // A decrement of a destination that has no pointer changes nothing
    got = pt_sc_pkg::sct_dec(row, 9'd99);
    sct_expect("decrement of an absent destination", got, row);

    $display("sct: %0d random read-modify-writes", trials);
    for (int t = 0; t < trials; t++) begin
      bit   inc;
      bit   dec;
      bit   new_ptr;
      int   slot;
      set_t dest;
      set_t dec_dest;
      int   valid_slots[$];
      int   free_slots [$];
      row = random_row();
      for (int k = 0; k < SCT_K; k++) begin
        if (row[k].valid) valid_slots.push_back(k);
        else free_slots.push_back(k);
      end
      inc     = pct(70);
      dec     = pct(60) && (valid_slots.size() != 0);
      new_ptr = (free_slots.size() != 0) && ((valid_slots.size() == 0) || pct(40));
      if (new_ptr) begin
        slot = free_slots[rnd(free_slots.size())];
        dest = set_t'(100 + rnd(4));
      end else begin
        slot = (valid_slots.size() != 0) ? valid_slots[rnd(valid_slots.size())] : 0;
        dest = '0;
        inc &= (valid_slots.size() != 0) && (row[slot].count < 5'(SCT_COUNT_MAX));
      end
      dec_dest = dec ? row[valid_slots[rnd(valid_slots.size())]].dest : set_t'(200);
      if (dec && inc && !new_ptr && pct(50)) dec_dest = row[slot].dest;
      got = pt_sc_pkg::sct_update(row, inc, 2'(slot), new_ptr, dest, dec, dec_dest);
      sct_expect($sformatf("trial %0d", t), got, model_rmw(
                 row, inc, slot, new_ptr, dest, dec, dec_dest));
      if (inc && !dec) begin
        got = pt_sc_pkg::sct_inc(row, 2'(slot), new_ptr, dest);
        sct_expect($sformatf("trial %0d increment", t), got, model_rmw(
                   row, 1'b1, slot, new_ptr, dest, 1'b0, dec_dest));
      end
      if (dec && !inc) begin
        got = pt_sc_pkg::sct_dec(row, dec_dest);
        sct_expect($sformatf("trial %0d decrement", t), got, model_rmw(
                   row, 1'b0, slot, 1'b0, dest, 1'b1, dec_dest));
      end
    end
    $display("sct: %0d rows checked", sct_checked);
  endtask

  // ------------------------------------------------------------------------------------------
  // Retention queue: scoreboard of pushes, passes, results and write-backs
  // ------------------------------------------------------------------------------------------

  typedef enum int {
    Q_FREE,
    Q_SELECT,
    Q_SELECT_WAIT,
    Q_INSTALL,
    Q_INSTALL_WAIT,
    Q_EVICT,
    Q_DONE
  } q_state_e;

  q_state_e           q_state         [RETQ_DEPTH];
  retq_push_t         q_push          [RETQ_DEPTH];
  line_data_t         q_data          [RETQ_DEPTH];
  word_flags_t        q_poison        [RETQ_DEPTH];
  logic         [1:0] q_halves        [RETQ_DEPTH];
  int                 q_data_at       [RETQ_DEPTH];
  way_t               q_way           [RETQ_DEPTH];
  logic               q_vvalid        [RETQ_DEPTH];
  line_addr_t         q_vaddr         [RETQ_DEPTH];
  victim_info_t       q_vinfo         [RETQ_DEPTH];
  int                 q_seq           [RETQ_DEPTH];
  int                 q_since         [RETQ_DEPTH];
  int                 q_must          [RETQ_DEPTH];
  int                 q_earliest      [RETQ_DEPTH];
  logic               q_exact         [RETQ_DEPTH];
  int                 q_changed       [RETQ_DEPTH];
  int                 push_seq;

  dres_t              data_sched      [int];
  mres_t              res_sched       [int];

  int                 r_push_pct;
  int                 r_ready_pct;
  int                 r_wb_ready_pct;
  int                 r_data_delay;
  int                 r_latency;
  int                 r_noway_pct;
  int                 r_retry_pct;
  int                 r_reject_pct;
  int                 r_dirty_pct;

  int                 n_pushes;
  int                 n_installs;
  int                 n_rejects;
  int                 n_retries;
  int                 n_noway;
  int                 n_wbs;
  int                 n_drops;
  int                 n_poison_drops;
  int                 n_full;

  logic               force_push;
  logic               prev_pass_valid;
  logic               prev_pass_ready;
  retq_pass_t         prev_pass;
  logic               prev_wb_valid;
  logic               prev_wb_ready;
  wb_entry_t          prev_wb;

  function automatic line_data_t random_line();
    line_data_t line;
    for (int w = 0; w < LINE_W / 32; w++) line[w*32+:32] = 32'(rnd(32'h7fffffff)) ^ 32'(w);
    return line;
  endfunction

  function automatic void retq_model_reset();
    for (int e = 0; e < RETQ_DEPTH; e++) begin
      q_state[e]   = Q_FREE;
      q_halves[e]  = '0;
      q_changed[e] = cycle;
    end
    data_sched.delete();
    res_sched.delete();
    prev_pass_valid = 1'b0;
    prev_wb_valid   = 1'b0;
  endfunction

  function automatic bit q_busy(input int e);
    return (q_state[e] != Q_FREE) && (q_state[e] != Q_DONE);
  endfunction

  function automatic void q_enter(input int e, input q_state_e state);
    q_state[e]   = state;
    q_since[e]   = cycle + 1;
    q_changed[e] = cycle;
  endfunction

  // The cycle from which an entry must be asking for a pass, or a large number. A clean line
  // asks for its select only once both halves are in.
  function automatic int q_pass_due(input int e);
    if ((q_state[e] == Q_SELECT) && q_push[e].dirty) return q_must[e];
    if ((q_state[e] == Q_SELECT) && (q_halves[e] == 2'b11)) begin
      return (q_must[e] > q_data_at[e]) ? q_must[e] : q_data_at[e];
    end
    if ((q_state[e] == Q_INSTALL) && (q_halves[e] == 2'b11)) begin
      return (q_since[e] > q_data_at[e]) ? q_since[e] : q_data_at[e];
    end
    return 1 << 30;
  endfunction

  // Keep the fields a pass of its kind carries; a select carries no line data
  function automatic retq_pass_t pass_fields(input retq_pass_t value);
    retq_pass_t result;
    result = value;
    if (value.kind == MOP_SELECT) begin
      result.way    = '0;
      result.dirty  = 1'b0;
      result.poison = '0;
      result.victim = '0;
      result.data   = '0;
    end
    return result;
  endfunction

  // Check the outputs, which come from registers, before the inputs of this cycle are set
  task automatic retq_check_outputs();
    int offered;
    bit fresh_offer;

    // Entries that finished may be freed a few cycles later
    for (int e = 0; e < RETQ_DEPTH; e++) begin
      if ((q_state[e] == Q_DONE) && !cam_valid[e]) q_state[e] = Q_FREE;
      if ((q_state[e] == Q_DONE) && (cycle - q_changed[e] > FREE_WINDOW)) begin
        fail($sformatf("entry %0d not freed %0d cycles after it finished", e, FREE_WINDOW));
        q_state[e] = Q_FREE;
      end
      if (q_busy(e) && (cycle - q_changed[e] > HANG_CYCLES)) begin
        fail($sformatf("entry %0d stuck in state %0d", e, q_state[e]));
        q_changed[e] = cycle;
      end
    end

    // Queue view
    for (int e = 0; e < RETQ_DEPTH; e++) begin
      if (q_busy(e) && (!cam_valid[e] || (cam_addr[e] != q_push[e].addr))) begin
        fail($sformatf("entry %0d in use but CAM valid %0d addr %h", e, cam_valid[e], cam_addr[e]));
      end
      if ((q_state[e] == Q_FREE) && cam_valid[e]) fail($sformatf("entry %0d free in CAM", e));
      if (resv_valid[e] != ((q_state[e] == Q_INSTALL) || (q_state[e] == Q_INSTALL_WAIT))) begin
        fail($sformatf("entry %0d reservation %0d in state %0d", e, resv_valid[e], q_state[e]));
      end else if (resv_valid[e] && ((resv_set[e] != q_push[e].dest) ||
                                     (resv_way[e] != q_way[e]))) begin
        fail($sformatf("entry %0d reserves set %0d way %0d", e, resv_set[e], resv_way[e]));
      end
      if (victim_valid[e] != (resv_valid[e] && q_vvalid[e])) begin
        fail($sformatf("entry %0d victim valid %0d", e, victim_valid[e]));
      end else if (victim_valid[e] && (victim_addr[e] != q_vaddr[e])) begin
        fail($sformatf("entry %0d victim address %h", e, victim_addr[e]));
      end
    end
    if (room != !(&cam_valid)) fail("room does not match the free entries");
    if (room && cam_valid[push_idx]) fail("push index names an entry in use");
    if (empty != !(|cam_valid)) fail("empty does not match the entries");
    begin
      bit all_busy;
      all_busy = 1'b1;
      for (int e = 0; e < RETQ_DEPTH; e++) all_busy &= q_busy(e);
      if (all_busy && room) fail("room with every entry in use");
    end

    // Pass offer
    fresh_offer = !(prev_pass_valid && !prev_pass_ready);
    if (!fresh_offer && (!pass_valid || (pass_fields(pass) != pass_fields(prev_pass)))) begin
      fail("pass offer withdrawn or changed");
    end
    if (pass_valid) begin
      offered = int'(pass.idx);
      if (pass.kind == MOP_SELECT) begin
        if ((q_state[offered] != Q_SELECT) || (cycle < q_earliest[offered])) begin
          fail($sformatf("select offered for entry %0d in state %0d", offered, q_state[offered]));
        end
        if (pass.dirty != q_push[offered].dirty) begin
          fail($sformatf("select of entry %0d: dirty %0d", offered, pass.dirty));
        end else if (!q_push[offered].dirty && ((q_halves[offered] != 2'b11) ||
                                                (pass.poison != q_poison[offered]))) begin
          fail($sformatf(
               "select of clean entry %0d: halves %b poison %h",
               offered,
               q_halves[offered],
               pass.poison
               ));
        end
      end else if ((q_state[offered] != Q_INSTALL) || (q_halves[offered] != 2'b11)) begin
        fail($sformatf(
             "install offered for entry %0d in state %0d halves %b",
             offered,
             q_state[offered],
             q_halves[offered]
             ));
      end
      if ((pass.addr != q_push[offered].addr) || (pass.src_set != q_push[offered].src_set) ||
          (pass.dest != q_push[offered].dest) || (pass.slot != q_push[offered].slot) ||
          (pass.part != q_push[offered].part)) begin
        fail($sformatf("pass of entry %0d carries the wrong line", offered));
      end
      if ((pass.kind == MOP_INSTALL) && ((pass.way != q_way[offered]) ||
          (pass.dirty != q_push[offered].dirty) || (pass.poison != q_poison[offered]) ||
          (pass.victim != q_vinfo[offered]) || (pass.data != q_data[offered]))) begin
        fail($sformatf(
             "install of entry %0d: way %0d dirty %0d poison %h victim %h",
             offered,
             pass.way,
             pass.dirty,
             pass.poison,
             pass.victim
             ));
      end
      // Oldest first among entries that have been asking
      if (fresh_offer) begin
        for (int e = 0; e < RETQ_DEPTH; e++) begin
          if ((e != offered) && (q_pass_due(
                  e
              ) <= cycle) && ((q_state[e] != Q_SELECT) || q_exact[e]) &&
                  (q_seq[e] < q_seq[offered])) begin
            fail($sformatf("pass of entry %0d offered ahead of older entry %0d", offered, e));
          end
        end
      end
    end
    for (int e = 0; e < RETQ_DEPTH; e++) begin
      if ((q_pass_due(e) <= cycle) && !pass_valid) begin
        fail($sformatf("entry %0d waits for a pass that is not offered", e));
      end
    end

    // Write-back offer
    if (prev_wb_valid && !prev_wb_ready && (!wb_valid || (wb != prev_wb))) begin
      fail("write-back offer withdrawn or changed");
    end
    if (wb_valid) begin
      int found;
      found = -1;
      for (int e = 0; e < RETQ_DEPTH; e++) begin
        if ((q_state[e] == Q_EVICT) && (wb.addr == q_push[e].addr)) found = e;
      end
      if (found < 0) begin
        fail($sformatf("write-back of %h from no evicted entry", wb.addr));
      end else if (!q_push[found].dirty || (q_halves[found] != 2'b11) || (wb.mask != '1) ||
                   (wb.poison != q_poison[found]) || (wb.data != q_data[found])) begin
        fail($sformatf("write-back of entry %0d: mask %h poison %h", found, wb.mask, wb.poison));
      end
    end
    for (int e = 0; e < RETQ_DEPTH; e++) begin
      if ((q_state[e] == Q_EVICT) && q_push[e].dirty && (q_halves[e] == 2'b11) &&
          (cycle > q_since[e]) && (cycle > q_data_at[e]) && !wb_valid) begin
        fail($sformatf("entry %0d waits for a write-back that is not offered", e));
      end
    end
  endtask

  // Schedule the two halves of a pushed line on free cycles of the data bus
  function automatic void schedule_data(input int e);
    int when;
    when = cycle + 1 + rnd(r_data_delay);
    for (int half = 0; half < 2; half++) begin
      dres_t result;
      while (data_sched.exists(when)) when++;
      result           = '0;
      result.dst       = DDST_RETQ;
      result.slot      = ROB_W'(e);
      result.dirty     = q_push[e].dirty;
      result.half      = half[0];
      result.poison    = q_poison[e][half*4+:4];
      result.corrected = 4'(rnd(16));
      result.data      = q_data[e][half*HALF_W+:HALF_W];
      data_sched[when] = result;
      when += 1 + (pct(30) ? rnd(4) : 0);
    end
  endfunction

  // Answer a pass after the pipeline latency
  function automatic void schedule_result(input int e, input mop_kind_e kind);
    mres_t result;
    result     = '0;
    result.idx = mshr_idx_t'(e);
    if (kind == MOP_SELECT) begin
      int draw;
      draw = rnd(100);
      if (!q_push[e].dirty && (q_poison[e] != '0)) begin
        // The pipeline drops a clean line with an uncorrectable word
        result.kind = MRES_NO_WAY;
        n_poison_drops++;
      end else if (draw < r_noway_pct) begin
        result.kind = MRES_NO_WAY;
      end else if (draw < r_noway_pct + r_retry_pct) begin
        result.kind = MRES_RETRY;
      end else begin
        result.kind            = MRES_SELECTED;
        result.way             = way_t'(rnd(NUM_WAYS));
        result.victim_valid    = pct(70);
        result.victim_addr     = {25'(rnd(1 << 25)), q_push[e].dest};
        result.victim.valid    = result.victim_valid;
        result.victim.retained = pct(30);
        result.victim.src_set  = set_t'(rnd(NUM_SETS));
        result.victim.part     = part_t'(rnd(NUM_PARTS));
      end
    end else begin
      result.kind = pct(r_reject_pct) ? MRES_REJECTED : MRES_INSTALLED;
    end
    res_sched[cycle+r_latency] = result;
  endfunction

  // One cycle of the queue: check, drive, and step the scoreboard as the edge will
  task automatic retq_cycle(input bit allow_push);
    retq_check_outputs();

    pass_ready = pct(r_ready_pct);
    wb_ready   = pct(r_wb_ready_pct);
    push_valid = 1'b0;
    if (allow_push && (force_push || pct(r_push_pct))) begin
      force_push = 1'b0;
      if (room) begin
        push_valid   = 1'b1;
        push.addr    = {25'(rnd(1 << 25)), 9'(rnd(NUM_SETS))};
        push.src_set = push.addr[SET_W-1:0];
        push.dest    = set_t'(rnd(NUM_SETS));
        push.slot    = 2'(rnd(SCT_K));
        push.part    = part_t'(rnd(NUM_PARTS));
        push.dirty   = pct(r_dirty_pct);
      end else begin
        n_full++;
      end
    end
    data_valid = 1'b0;
    data       = '0;
    if (data_sched.exists(cycle)) begin
      data_valid = 1'b1;
      data       = data_sched[cycle];
      data_sched.delete(cycle);
    end else if (pct(10)) begin
      // Data for other destinations passes by and must be ignored
      data_valid = 1'b1;
      data = '{
          dst: ddst_e'(rnd(2)),
          port: 3'(rnd(5)),
          slot: 6'(rnd(2)),
          dirty: 1'b1,
          writeback: 1'b0,
          half: 1'b0,
          poison: 4'hf,
          corrected: 4'h0,
          data: '1
      };
      if (pct(50)) data.dst = DDST_FWD;
    end
    res_valid = 1'b0;
    res       = '0;
    if (res_sched.exists(cycle)) begin
      res_valid = 1'b1;
      res       = res_sched[cycle];
      res_sched.delete(cycle);
    end

    prev_pass_valid = pass_valid;
    prev_pass_ready = pass_ready;
    prev_pass       = pass;
    prev_wb_valid   = wb_valid;
    prev_wb_ready   = wb_ready;
    prev_wb         = wb;

    // Push
    if (push_valid) begin
      int e;
      e = int'(push_idx);
      if (q_busy(e)) fail($sformatf("push into entry %0d, which is in use", e));
      q_push[e]     = push;
      q_data[e]     = random_line();
      q_poison[e]   = pct(20) ? 8'(rnd(256)) : '0;
      q_halves[e]   = '0;
      q_data_at[e]  = 1 << 30;
      q_seq[e]      = push_seq++;
      q_must[e]     = cycle + 1;
      q_exact[e]    = 1'b1;
      q_earliest[e] = cycle + 1;
      q_vvalid[e]   = 1'b0;
      q_enter(e, Q_SELECT);
      schedule_data(e);
      n_pushes++;
    end

    // Pass taken
    if (pass_valid && pass_ready) begin
      int e;
      e = int'(pass.idx);
      if (pass.kind == MOP_SELECT) begin
        q_enter(e, Q_SELECT_WAIT);
      end else begin
        q_enter(e, Q_INSTALL_WAIT);
      end
      schedule_result(e, pass.kind);
    end

    // Write-back taken
    if (wb_valid && wb_ready) begin
      for (int e = 0; e < RETQ_DEPTH; e++) begin
        if ((q_state[e] == Q_EVICT) && (wb.addr == q_push[e].addr)) begin
          q_enter(e, Q_DONE);
          n_wbs++;
        end
      end
    end

    // Data halves
    if (data_valid && (data.dst == DDST_RETQ)) begin
      int e;
      e                      = int'(data.slot);
      q_halves[e][data.half] = 1'b1;
      if (q_halves[e] == 2'b11) q_data_at[e] = cycle + 1;
    end

    // Results
    if (res_valid) begin
      int e;
      e = int'(res.idx);
      unique case (res.kind)
        MRES_SELECTED: begin
          q_way[e]    = res.way;
          q_vvalid[e] = res.victim_valid;
          q_vaddr[e]  = res.victim_addr;
          q_vinfo[e]  = res.victim;
          q_enter(e, Q_INSTALL);
        end
        MRES_RETRY: begin
          q_enter(e, Q_SELECT);
          q_must[e]     = cycle + BACKOFF_BOUND;
          q_exact[e]    = 1'b0;
          q_earliest[e] = cycle + 2;
          n_retries++;
        end
        MRES_NO_WAY: begin
          q_enter(e, Q_EVICT);
          n_noway++;
        end
        MRES_INSTALLED: begin
          q_enter(e, Q_DONE);
          n_installs++;
        end
        default: begin
          q_enter(e, Q_SELECT);
          q_must[e]     = cycle + 1;
          q_exact[e]    = 1'b1;
          q_earliest[e] = cycle + 1;
          n_rejects++;
        end
      endcase
    end

    // A clean line that found no way is dropped once its data is in
    for (int e = 0; e < RETQ_DEPTH; e++) begin
      if ((q_state[e] == Q_EVICT) && !q_push[e].dirty && (q_halves[e] == 2'b11)) begin
        q_enter(e, Q_DONE);
        n_drops++;
      end
    end

    @(negedge clk);
    cycle++;
  endtask

  task automatic retq_random();
    int reset_at;
    r_push_pct     = arg_or("push_pct", 30);
    r_ready_pct    = arg_or("ready_pct", 70);
    r_wb_ready_pct = arg_or("wb_ready_pct", 60);
    r_data_delay   = arg_or("data_delay", 4);
    r_latency      = arg_or("latency", 3 + rnd(3));
    r_noway_pct    = arg_or("noway_pct", 20);
    r_retry_pct    = arg_or("retry_pct", 15);
    r_reject_pct   = arg_or("reject_pct", 20);
    r_dirty_pct    = arg_or("dirty_pct", 50);
    reset_at       = arg_or("reset_at", -1);
    $display("retq: %0d cycles, push %0d%%, ready %0d%%, data delay up to %0d, latency %0d",
             cycles, r_push_pct, r_ready_pct, r_data_delay, r_latency);
    retq_model_reset();
    force_push = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("retq: reset at cycle %0d with %0d entries in use", c, $countones(cam_valid));
        idle_inputs();
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        if (!empty || pass_valid || wb_valid || !room) fail("queue not at rest in reset");
        rst_n = 1'b1;
        retq_model_reset();
        force_push = 1'b1;
      end
      retq_cycle(1'b1);
      if ((c % 5000) == 4999) begin
        $display("retq: cycle %0d, %0d pushes, %0d installs, %0d errors", c + 1, n_pushes,
                 n_installs, errors);
      end
    end

    // Drain with the pipeline always ready and every select succeeding in the end
    r_ready_pct    = 100;
    r_wb_ready_pct = 100;
    for (int c = 0; c < HANG_CYCLES && !(empty && data_sched.size() == 0); c++) retq_cycle(1'b0);
    repeat (8) retq_cycle(1'b0);
    if (!empty) fail("queue did not drain");
    $display("retq: %0d pushes, %0d installs, %0d rejects, %0d retries", n_pushes, n_installs,
             n_rejects, n_retries);
    $display("retq: %0d no way (%0d written back, %0d dropped), %0d pushes refused while full",
             n_noway, n_wbs, n_drops, n_full);
    $display("retq: %0d clean lines with an uncorrectable word dropped at their select",
             n_poison_drops);
    if ((n_pushes < 20) || (n_installs < 5)) fail("too little traffic through the queue");
  endtask

  // ------------------------------------------------------------------------------------------
  // Test selection
  // ------------------------------------------------------------------------------------------

  initial begin
    seed   = arg_or("seed", 1);
    cycles = arg_or("cycles", 20000);
    if (!$value$plusargs("test=%s", test)) test = "pressure";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (u64_t'(seed) * 64'hBF58_476D_1CE4_E5B9);
    errors    = 0;
    cycle     = 0;
    $display("sc: test %s seed %0d", test, seed);
    idle_inputs();
    rst_n = 1'b0;
    pressure_model_reset();
    apply_reset();

    unique case (test)
      "pressure":          pressure_random();
      "pressure_directed": pressure_directed();
      "decide":            decide_vectors();
      "decide_directed":   decide_directed();
      "retq":              retq_random();
      "sct":               sct_test();
      default:             fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) begin
      $display("PASS seed %0d test %s", seed, test);
    end else begin
      $display("FAIL seed %0d test %s: %0d errors", seed, test, errors);
    end
    $finish;
  end

endmodule
