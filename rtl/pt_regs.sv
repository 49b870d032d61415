// Register file

module pt_regs
  import pt_pkg::*;
  import pt_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // APB4
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [  APB_ADDR_W-1:0] i_paddr,
  input  logic [  APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_pstrb,
  input  logic [             2:0] i_pprot,
  input  logic                    i_out_en,
  output logic                    o_pready,
  output logic [  APB_DATA_W-1:0] o_prdata,
  output logic                    o_pslverr,

  // Configuration, and its register for the slices
  output cfg_t o_cfg,
  output cfg_t o_slice_cfg,

  // Status
  input logic i_init_done,
  input logic i_mem_ready,
  input logic i_idle,
  input logic i_empty,

  // Error reports, corrected words and counter events
  input logic       [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] i_slice_err_valid,
  input err_rep_t   [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] i_slice_err,
  input logic       [MAX_SLICES-1:0][  CORRECTED_W-1:0] i_corrected,
  input logic                                           i_mem_err_valid,
  input err_rep_t                                       i_mem_err,
  input slice_evt_t [MAX_SLICES-1:0]                    i_evt,

  // Error injection, one slice at a time, from a register for each slice
  output inj_t [MAX_SLICES-1:0] o_inj,
  input  logic [MAX_SLICES-1:0] i_inj_done,

  // Maintenance and CAR commands, and their status
  output maint_req_t    o_maint_req,
  input  maint_status_t i_maint_status,

  output logic o_irq_err,
  output logic o_irq_maint
);

  // APB access phase and setup phase copies
  logic                         awake_r;
  logic                         ready;
  logic                         access;
  logic                         read_transfer;
  logic                         write_transfer;
  logic                         write_en;
  logic       [ APB_DATA_W-1:0] pwdata_r;
  logic                         pstrb_full_r;

  // Address decode
  logic                         sel_id;
  logic                         sel_version;
  logic                         sel_ctrl;
  logic                         sel_status;
  logic                         sel_sc_cfg;
  logic                         sel_irq_status;
  logic                         sel_irq_enable;
  logic       [  NUM_PARTS-1:0] sel_part_mask;
  logic                         sel_car_ctrl;
  logic                         sel_car_base_lo;
  logic                         sel_car_base_hi;
  logic                         sel_car_cmd;
  logic                         sel_maint_cmd;
  logic                         sel_maint_start_lo;
  logic                         sel_maint_start_hi;
  logic                         sel_maint_end_lo;
  logic                         sel_maint_end_hi;
  logic                         sel_maint_sel;
  logic       [STASH_PORTS-1:0] sel_stash_base_lo;
  logic       [STASH_PORTS-1:0] sel_stash_base_hi;
  logic       [STASH_PORTS-1:0] sel_stash_cfg;
  logic                         sel_err_status;
  logic                         sel_err_loc;
  logic                         sel_err_addr_lo;
  logic                         sel_err_addr_hi;
  logic                         sel_err_count;
  logic                         sel_err_inj;
  logic                         sel_err_inj_bits;
  logic       [  NUM_PARTS-1:0] sel_cnt_occupancy;
  logic       [  NUM_PARTS-1:0] sel_cnt_misses;
  logic       [  NUM_PARTS-1:0] sel_cnt_hits;
  logic                         sel_cnt_ret_inserts;
  logic                         sel_cnt_ret_hits;
  logic                         sel_cnt_clear;
  logic                         mapped;

  // Write checks
  ctrl_t                        ctrl_wr;
  logic                         ctrl_legal;
  logic                         sc_cfg_legal;
  logic                         part_mask_legal;
  car_ctrl_t                    car_ctrl_wr;
  logic                         car_ctrl_legal;
  logic                         car_base_legal;
  logic                         car_cmd_legal;
  logic                         car_enter_wr;
  logic                         car_exit_wr;
  logic       [CAR_ALIGN_W-1:0] car_align_log2;
  logic       [CAR_ALIGN_W-1:0] car_ways_log2;
  logic                         car_base_aligned_r;
  logic       [     ADDR_W-1:0] car_align_mask;
  logic                         maint_start_wr;
  logic                         maint_cmd_legal;
  logic                         maint_slice_legal;
  logic       [STASH_PORTS-1:0] stash_base_lo_legal;
  logic       [STASH_PORTS-1:0] stash_cfg_legal;
  logic                         value_legal;
  logic                         write_error;
  logic                         maint_cmd_en;
  logic                         car_cmd_en;

  // Registers
  ctrl_t                        ctrl_r;
  sc_cfg_t                      sc_cfg_r;
  logic       [      IRQ_W-1:0] irq_status_r;
  logic       [      IRQ_W-1:0] irq_status_nxt;
  logic       [      IRQ_W-1:0] irq_enable_r;
  logic       [      IRQ_W-1:0] irq_enable_nxt;
  logic       [      IRQ_W-1:0] irq_set;
  logic       [      IRQ_W-1:0] irq_clear;
  logic       [      IRQ_W-1:0] irq_out_r;
  way_mask_t  [  NUM_PARTS-1:0] part_mask_r;
  car_ctrl_t                    car_ctrl_r;
  logic       [     ADDR_W-1:0] car_base_r;
  maint_cmd_t                   maint_cmd_r;
  logic       [     ADDR_W-1:0] maint_start_r;
  logic       [     ADDR_W-1:0] maint_end_r;
  maint_sel_t                   maint_sel_r;
  err_inj_t                     err_inj_r;
  inj_bits_t                    inj_bits_r;

  // Stash windows
  word_t      [STASH_PORTS-1:0] stash_base_lo_rd;
  word_t      [STASH_PORTS-1:0] stash_base_hi_rd;
  word_t      [STASH_PORTS-1:0] stash_cfg_rd;
  stash_win_t [STASH_PORTS-1:0] stash_win;

  // CAR and maintenance state
  logic                         car_live;
  logic                         car_busy;
  logic                         maint_busy;

  // Error log and counters
  logic                         err_clear_valid;
  logic                         err_clear_overflow;
  logic                         err_clear_counts;
  logic                         err_valid;
  logic                         err_overflow;
  err_rep_t                     err_entry;
  logic       [ERR_COUNT_W-1:0] err_corrected;
  logic       [ERR_COUNT_W-1:0] err_uncorrectable;
  logic                         err_irq;
  logic                         cnt_clear;
  occ_count_t [  NUM_PARTS-1:0] cnt_occupancy;
  evt_count_t [  NUM_PARTS-1:0] cnt_misses;
  evt_count_t [  NUM_PARTS-1:0] cnt_hits;
  evt_count_t                   cnt_ret_inserts;
  evt_count_t                   cnt_ret_hits;

  // Read path
  word_t                        status_word;
  word_t                        read_word;

  // Slice copies
  inj_t       [ MAX_SLICES-1:0] inj;
  cfg_t                         slice_cfg_r;
  inj_t       [ MAX_SLICES-1:0] slice_inj_r;

  // Answer with wait states until the block has left reset: while the block reset or either of
  // its stages is low, and in the first cycle after, when the decode may hold a setup phase it
  // missed in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
    end else begin
      awake_r <= 1'b1;
    end
  end

  // Decode on awake_r alone and hold the answer off with the output enable of the reset stages;
  // the block's reset input gates PREADY only at the pin. A write decoded while the answer is
  // held off is cleared by the reset at most two edges later.
  assign ready = awake_r;

  // Decode the transfer and the address
  pt_regs_decode u_decode (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_psel               (i_psel),
    .i_penable            (i_penable),
    .i_pwrite             (i_pwrite),
    .i_paddr              (i_paddr),
    .i_pwdata             (i_pwdata),
    .i_pstrb              (i_pstrb),
    .i_ready              (ready),
    .o_access             (access),
    .o_read               (read_transfer),
    .o_write              (write_transfer),
    .o_write_en           (write_en),
    .o_wdata              (pwdata_r),
    .o_strb_full          (pstrb_full_r),
    .o_mapped             (mapped),
    .o_sel_id             (sel_id),
    .o_sel_version        (sel_version),
    .o_sel_ctrl           (sel_ctrl),
    .o_sel_status         (sel_status),
    .o_sel_sc_cfg         (sel_sc_cfg),
    .o_sel_irq_status     (sel_irq_status),
    .o_sel_irq_enable     (sel_irq_enable),
    .o_sel_part_mask      (sel_part_mask),
    .o_sel_car_ctrl       (sel_car_ctrl),
    .o_sel_car_base_lo    (sel_car_base_lo),
    .o_sel_car_base_hi    (sel_car_base_hi),
    .o_sel_car_cmd        (sel_car_cmd),
    .o_sel_maint_cmd      (sel_maint_cmd),
    .o_sel_maint_start_lo (sel_maint_start_lo),
    .o_sel_maint_start_hi (sel_maint_start_hi),
    .o_sel_maint_end_lo   (sel_maint_end_lo),
    .o_sel_maint_end_hi   (sel_maint_end_hi),
    .o_sel_maint_sel      (sel_maint_sel),
    .o_sel_stash_base_lo  (sel_stash_base_lo),
    .o_sel_stash_base_hi  (sel_stash_base_hi),
    .o_sel_stash_cfg      (sel_stash_cfg),
    .o_sel_err_status     (sel_err_status),
    .o_sel_err_loc        (sel_err_loc),
    .o_sel_err_addr_lo    (sel_err_addr_lo),
    .o_sel_err_addr_hi    (sel_err_addr_hi),
    .o_sel_err_count      (sel_err_count),
    .o_sel_err_inj        (sel_err_inj),
    .o_sel_err_inj_bits   (sel_err_inj_bits),
    .o_sel_cnt_occupancy  (sel_cnt_occupancy),
    .o_sel_cnt_misses     (sel_cnt_misses),
    .o_sel_cnt_hits       (sel_cnt_hits),
    .o_sel_cnt_ret_inserts(sel_cnt_ret_inserts),
    .o_sel_cnt_ret_hits   (sel_cnt_ret_hits),
    .o_sel_cnt_clear      (sel_cnt_clear)
  );

  // Take the CAR state from the controller
  assign car_live = i_maint_status.car_live;

  // Check CTRL: the slice count changes only on a disabled, empty and idle block
  assign ctrl_wr = ctrl_t'(pwdata_r[$bits(ctrl_t)-1:0]);
  assign ctrl_legal = (ctrl_wr.slices_log2 != SLICES_ILLEGAL) &&
      ((ctrl_wr.slices_log2 == ctrl_r.slices_log2) ||
       (!ctrl_r.enable && !ctrl_wr.enable && i_empty && i_idle));

  // Check SC_CFG and the partition masks
  assign sc_cfg_legal = pwdata_r[SCT_LIMIT_LSB+:SCT_LIMIT_W] <= SCT_LIMIT_MAX;
  assign part_mask_legal = pwdata_r[NUM_WAYS-1:0] != '0;

  // Check CAR_CTRL, CAR_BASE and CAR_CMD
  assign car_ctrl_wr = car_ctrl_t'({
    pwdata_r[CAR_PART_LSB+:PART_W],
    pwdata_r[CAR_EXIT_LSB+:$bits(car_exit_e)],
    pwdata_r[CAR_WAYS_LSB+:CAR_WAYS_W]
  });
  assign car_ctrl_legal = !car_live && !car_busy && (car_ctrl_wr.ways != '0) &&
      (car_ctrl_wr.ways <= CAR_WAYS_MAX) && (car_ctrl_wr.exit_mode <= CAR_EXIT_DISCARD);
  assign car_base_legal = !car_live && !car_busy;
  assign car_enter_wr = pwdata_r[CAR_ENTER_BIT];
  assign car_exit_wr = pwdata_r[CAR_EXIT_BIT];

  // Check the window base against the power of two at or above WAYS x S x 32 KiB. The check
  // reads only registers, so it is registered to keep it off the write enables.
  assign car_ways_log2 = ceil_log2_ways(car_ctrl_r.ways);
  assign car_align_log2 = car_ways_log2 + CAR_ALIGN_W'(CAR_WAY_LOG2) +
      CAR_ALIGN_W'(ctrl_r.slices_log2);
  assign car_align_mask = (ADDR_W'(1) << car_align_log2) - ADDR_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_base_aligned_r <= 1'b0;
    end else begin
      car_base_aligned_r <= (car_base_r & car_align_mask) == '0;
    end
  end

  always_comb begin
    car_cmd_legal = 1'b1;
    if (car_enter_wr && car_exit_wr) begin
      car_cmd_legal = 1'b0;
    end else if (car_enter_wr) begin
      car_cmd_legal = !car_live && !car_busy && ctrl_r.enable && car_base_aligned_r;
    end else if (car_exit_wr) begin
      car_cmd_legal = car_live && !car_busy;
    end
  end

  // Check MAINT_CMD: one command at a time, and a set/way command on an enabled slice
  assign maint_start_wr = pwdata_r[MAINT_START_BIT];
  assign maint_slice_legal = (pwdata_r[MAINT_SCOPE_LSB+:2] != MSCOPE_SETWAY) ||
      ((32'(maint_sel_r.slice) >> ctrl_r.slices_log2) == 0);
  assign maint_cmd_legal = !maint_start_wr || (!maint_busy && !car_busy &&
      (pwdata_r[MAINT_OP_LSB+:2] != '0) && maint_slice_legal);

  // Select the check of the addressed register
  always_comb begin
    value_legal = 1'b1;
    if (sel_ctrl) value_legal = ctrl_legal;
    if (sel_sc_cfg) value_legal = sc_cfg_legal;
    if (|sel_part_mask) value_legal = part_mask_legal;
    if (sel_car_ctrl) value_legal = car_ctrl_legal;
    if (sel_car_base_lo || sel_car_base_hi) value_legal = car_base_legal;
    if (sel_car_cmd) value_legal = car_cmd_legal;
    if (sel_maint_cmd) value_legal = maint_cmd_legal;
    if (|(sel_stash_base_lo & ~stash_base_lo_legal)) value_legal = 1'b0;
    if (|(sel_stash_cfg & ~stash_cfg_legal)) value_legal = 1'b0;
  end

  // Enable each register from its own select and check only. The selects are one-hot, so
  // this equals a write without error and keeps the wide OR of the decode off the enables.
  assign write_error  = !mapped || !pstrb_full_r || !value_legal;
  assign maint_cmd_en = write_en && sel_maint_cmd && maint_cmd_legal;
  assign car_cmd_en   = write_en && sel_car_cmd && car_cmd_legal;

  // Control, CAR, maintenance and injection registers
  pt_regs_bank u_bank (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_write_en          (write_en),
    .i_wdata             (pwdata_r),
    .i_sel_ctrl          (sel_ctrl),
    .i_sel_sc_cfg        (sel_sc_cfg),
    .i_sel_part_mask     (sel_part_mask),
    .i_sel_car_ctrl      (sel_car_ctrl),
    .i_sel_car_base_lo   (sel_car_base_lo),
    .i_sel_car_base_hi   (sel_car_base_hi),
    .i_sel_maint_start_lo(sel_maint_start_lo),
    .i_sel_maint_start_hi(sel_maint_start_hi),
    .i_sel_maint_end_lo  (sel_maint_end_lo),
    .i_sel_maint_end_hi  (sel_maint_end_hi),
    .i_sel_maint_sel     (sel_maint_sel),
    .i_sel_err_inj       (sel_err_inj),
    .i_sel_err_inj_bits  (sel_err_inj_bits),
    .i_ctrl_wr           (ctrl_wr),
    .i_ctrl_legal        (ctrl_legal),
    .i_sc_cfg_legal      (sc_cfg_legal),
    .i_part_mask_legal   (part_mask_legal),
    .i_car_ctrl_wr       (car_ctrl_wr),
    .i_car_ctrl_legal    (car_ctrl_legal),
    .i_car_base_legal    (car_base_legal),
    .i_maint_cmd_en      (maint_cmd_en),
    .i_maint_start_wr    (maint_start_wr),
    .i_car_cmd_en        (car_cmd_en),
    .i_car_enter_wr      (car_enter_wr),
    .i_car_exit_wr       (car_exit_wr),
    .i_empty             (i_empty),
    .i_idle              (i_idle),
    .i_car_live          (i_maint_status.car_live),
    .i_car_busy          (i_maint_status.car_busy),
    .i_maint_busy        (i_maint_status.maint_busy),
    .o_ctrl              (ctrl_r),
    .o_sc_cfg            (sc_cfg_r),
    .o_part_mask         (part_mask_r),
    .o_car_ctrl          (car_ctrl_r),
    .o_car_base          (car_base_r),
    .o_maint_cmd         (maint_cmd_r),
    .o_maint_start       (maint_start_r),
    .o_maint_end         (maint_end_r),
    .o_maint_sel         (maint_sel_r),
    .o_err_inj           (err_inj_r),
    .o_inj_bits          (inj_bits_r),
    .o_car_busy          (car_busy),
    .o_maint_busy        (maint_busy),
    .o_inj               (inj),
    .i_inj_done          (i_inj_done),
    .o_maint_req         (o_maint_req)
  );

  // Stash windows of the radio ports
  for (genvar r = 0; r < STASH_PORTS; r++) begin : g_stash
    pt_regs_stash u_stash (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_base_lo   (write_en && sel_stash_base_lo[r] && stash_base_lo_legal[r]),
      .i_wr_base_hi   (write_en && sel_stash_base_hi[r]),
      .i_wr_cfg       (write_en && sel_stash_cfg[r] && stash_cfg_legal[r]),
      .i_wdata        (pwdata_r),
      .o_base_lo_legal(stash_base_lo_legal[r]),
      .o_cfg_legal    (stash_cfg_legal[r]),
      .o_base_lo      (stash_base_lo_rd[r]),
      .o_base_hi      (stash_base_hi_rd[r]),
      .o_cfg          (stash_cfg_rd[r]),
      .o_win          (stash_win[r])
    );
  end

  // Error log and error counts
  assign err_clear_valid    = write_en && sel_err_status && pwdata_r[ERR_VALID_BIT];
  assign err_clear_overflow = write_en && sel_err_status && pwdata_r[ERR_OVERFLOW_BIT];
  assign err_clear_counts   = write_en && sel_err_count;

  pt_err_log u_err_log (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_slice_err_valid(i_slice_err_valid),
    .i_slice_err      (i_slice_err),
    .i_corrected      (i_corrected),
    .i_mem_err_valid  (i_mem_err_valid),
    .i_mem_err        (i_mem_err),
    .i_clear_valid    (err_clear_valid),
    .i_clear_overflow (err_clear_overflow),
    .i_clear_counts   (err_clear_counts),
    .o_valid          (err_valid),
    .o_overflow       (err_overflow),
    .o_entry          (err_entry),
    .o_corrected      (err_corrected),
    .o_uncorrectable  (err_uncorrectable),
    .o_irq            (err_irq)
  );

  // Event counters
  assign cnt_clear = write_en && sel_cnt_clear && pwdata_r[CNT_CLEAR_BIT];

  pt_counters u_counters (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_evt        (i_evt),
    .i_clear      (cnt_clear),
    .o_occupancy  (cnt_occupancy),
    .o_misses     (cnt_misses),
    .o_hits       (cnt_hits),
    .o_ret_inserts(cnt_ret_inserts),
    .o_ret_hits   (cnt_ret_hits)
  );

  // Interrupts: a new event wins over a clear in the same cycle
  assign irq_set[IRQ_ERR_BIT]   = err_irq;
  assign irq_set[IRQ_MAINT_BIT] = i_maint_status.done;
  assign irq_clear              = (write_en && sel_irq_status) ? pwdata_r[IRQ_W-1:0] : '0;
  assign irq_status_nxt         = (irq_status_r & ~irq_clear) | irq_set;
  assign irq_enable_nxt         = (write_en && sel_irq_enable) ? pwdata_r[IRQ_W-1:0] : irq_enable_r;

  // Register the interrupt lines from the next state, so they follow the registers exactly
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_out_r    <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_out_r    <= irq_status_nxt & irq_enable_nxt;
    end
  end

  assign o_irq_err   = irq_out_r[IRQ_ERR_BIT];
  assign o_irq_maint = irq_out_r[IRQ_MAINT_BIT];

  // Assemble STATUS. CAR_LIVE drops with the exit pulse, a cycle before the controller's flag,
  // so STATUS shows the window ended from the cycle in which bursts see it ended.
  always_comb begin
    status_word                        = '0;
    status_word[STATUS_INIT_DONE_BIT]  = i_init_done;
    status_word[STATUS_MEM_READY_BIT]  = i_mem_ready;
    status_word[STATUS_IDLE_BIT]       = i_idle;
    status_word[STATUS_EMPTY_BIT]      = i_empty;
    status_word[STATUS_CAR_LIVE_BIT]   = car_live && !o_maint_req.car_exit;
    status_word[STATUS_CAR_BUSY_BIT]   = car_busy;
    status_word[STATUS_MAINT_BUSY_BIT] = maint_busy;
  end

  // Read multiplexer; selects are one-hot
  always_comb begin
    read_word = '0;
    if (sel_id) read_word = ID_VALUE;
    if (sel_version) read_word = VERSION_VALUE;
    if (sel_ctrl) read_word = word_t'(ctrl_r);
    if (sel_status) read_word = status_word;
    if (sel_sc_cfg) begin
      read_word[ALPHA_W-1:0]                = sc_cfg_r.alpha;
      read_word[SCT_LIMIT_LSB+:SCT_LIMIT_W] = sc_cfg_r.sct_limit;
    end
    if (sel_irq_status) read_word = word_t'(irq_status_r);
    if (sel_irq_enable) read_word = word_t'(irq_enable_r);
    for (int n = 0; n < NUM_PARTS; n++) begin
      if (sel_part_mask[n]) read_word = word_t'(part_mask_r[n]);
    end
    if (sel_car_ctrl) begin
      read_word[CAR_WAYS_LSB+:CAR_WAYS_W]        = car_ctrl_r.ways;
      read_word[CAR_EXIT_LSB+:$bits(car_exit_e)] = car_ctrl_r.exit_mode;
      read_word[CAR_PART_LSB+:PART_W]            = car_ctrl_r.part;
    end
    if (sel_car_base_lo) read_word = car_base_r[APB_DATA_W-1:0];
    if (sel_car_base_hi) read_word = word_t'(car_base_r[ADDR_W-1:APB_DATA_W]);
    if (sel_maint_cmd) begin
      read_word[MAINT_OP_LSB+:2]    = maint_cmd_r.op;
      read_word[MAINT_SCOPE_LSB+:2] = maint_cmd_r.scope;
      read_word[APB_DATA_W-1]       = maint_busy;
    end
    if (sel_maint_start_lo) read_word = maint_start_r[APB_DATA_W-1:0];
    if (sel_maint_start_hi) read_word = word_t'(maint_start_r[ADDR_W-1:APB_DATA_W]);
    if (sel_maint_end_lo) read_word = maint_end_r[APB_DATA_W-1:0];
    if (sel_maint_end_hi) read_word = word_t'(maint_end_r[ADDR_W-1:APB_DATA_W]);
    if (sel_maint_sel) begin
      read_word[MAINT_SEL_PART_LSB+:PART_W]   = maint_sel_r.part;
      read_word[MAINT_SEL_SET_LSB+:SET_W]     = maint_sel_r.set;
      read_word[MAINT_SEL_WAY_LSB+:WAY_W]     = maint_sel_r.way;
      read_word[MAINT_SEL_SLICE_LSB+:SLICE_W] = maint_sel_r.slice;
    end
    for (int r = 0; r < STASH_PORTS; r++) begin
      if (sel_stash_base_lo[r]) read_word = stash_base_lo_rd[r];
      if (sel_stash_base_hi[r]) read_word = stash_base_hi_rd[r];
      if (sel_stash_cfg[r]) read_word = stash_cfg_rd[r];
    end
    if (sel_err_status) begin
      read_word[ERR_VALID_BIT]                   = err_valid;
      read_word[ERR_OVERFLOW_BIT]                = err_overflow;
      read_word[ERR_KIND_LSB+:$bits(err_kind_e)] = err_entry.kind;
    end
    if (sel_err_loc) begin
      read_word[ERR_LOC_SLICE_LSB+:SLICE_W]       = err_entry.slice;
      read_word[ERR_LOC_SET_LSB+:SET_W]           = err_entry.set;
      read_word[ERR_LOC_WAY_LSB+:WAY_W]           = err_entry.way;
      read_word[ERR_LOC_SYNDROME_LSB+:SYNDROME_W] = err_entry.syndrome;
    end
    if (sel_err_addr_lo) read_word = {err_entry.addr[LINE_LO_W-1:0], OFFSET_W'(0)};
    if (sel_err_addr_hi) read_word = word_t'(err_entry.addr[LINE_ADDR_W-1:LINE_LO_W]);
    if (sel_err_count) begin
      read_word[ERR_COUNT_W-1:0]                    = err_corrected;
      read_word[ERR_UNCORRECTABLE_LSB+:ERR_COUNT_W] = err_uncorrectable;
    end
    if (sel_err_inj) read_word = word_t'(err_inj_r);
    for (int n = 0; n < NUM_PARTS; n++) begin
      if (sel_cnt_occupancy[n]) read_word = word_t'(cnt_occupancy[n]);
      if (sel_cnt_misses[n]) read_word = cnt_misses[n];
      if (sel_cnt_hits[n]) read_word = cnt_hits[n];
    end
    if (sel_cnt_ret_inserts) read_word = cnt_ret_inserts;
    if (sel_cnt_ret_hits) read_word = cnt_ret_hits;
    if (sel_err_inj_bits) begin
      read_word[INJ_BIT_A_LSB+:INJ_BIT_W] = inj_bits_r.bit_a;
      read_word[INJ_BIT_B_LSB+:INJ_BIT_W] = inj_bits_r.bit_b;
    end
  end

  // Answer in the first access cycle out of reset; an error read returns zero. PRDATA and the
  // choice of PSLVERR come from the setup-phase flops alone, because PSEL and PWRITE arrive late
  // and would fan out over every data bit. PRDATA outside a read's access cycle is not sampled.
  assign o_pready  = ready && i_out_en;
  assign o_prdata  = (read_transfer && mapped) ? read_word : '0;
  assign o_pslverr = access && i_out_en && (write_transfer ? write_error : !mapped);

  // Configuration
  always_comb begin
    o_cfg                = '0;
    o_cfg.enable         = ctrl_r.enable;
    o_cfg.slices_log2    = ctrl_r.slices_log2;
    o_cfg.policy_plru    = ctrl_r.policy_plru;
    o_cfg.ret_enable     = ctrl_r.ret_enable;
    o_cfg.probe_parallel = ctrl_r.probe_parallel;
    o_cfg.alpha          = sc_cfg_r.alpha;
    o_cfg.sct_limit      = sc_cfg_r.sct_limit;
    o_cfg.part_mask      = part_mask_r;
    o_cfg.car_live       = i_maint_status.car_live;
    o_cfg.car_base       = car_base_r;
    o_cfg.car_size       = ADDR_W'(car_ctrl_r.ways) << (CAR_WAY_LOG2 + 32'(ctrl_r.slices_log2));
    o_cfg.lock_mask      = i_maint_status.lock_mask;
    o_cfg.noretain       = i_maint_status.noretain;
    o_cfg.car_part       = car_ctrl_r.part;
    o_cfg.stash          = stash_win;
  end

  // Drive the slices' configuration and injection wires from registers. The slices read no
  // stash window, so their copy carries zeros there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_cfg_r <= '0;
      slice_inj_r <= '0;
    end else begin
      slice_cfg_r       <= o_cfg;
      slice_cfg_r.stash <= '0;
      slice_inj_r       <= inj;
    end
  end

  assign o_slice_cfg = slice_cfg_r;
  assign o_inj       = slice_inj_r;

  // APB response, with wait states only out of reset
  a_pready_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && i_out_en |-> o_pready);

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && i_out_en |-> o_pready);

  a_pslverr_in_access_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access);

  a_prdata_zero_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (access && o_pslverr) |-> o_prdata == '0);

  // CAR_CTRL and CAR_BASE writes are refused while the window is live or busy
  a_car_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && i_out_en && i_pwrite && (sel_car_ctrl || sel_car_base_lo || sel_car_base_hi) &&
      (car_live || car_busy) |-> o_pslverr);

  // Interrupt lines follow the registers
  a_irq_err_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq_err == (irq_status_r[IRQ_ERR_BIT] && irq_enable_r[IRQ_ERR_BIT]));

  a_irq_maint_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq_maint == (irq_status_r[IRQ_MAINT_BIT] && irq_enable_r[IRQ_MAINT_BIT]));

endmodule
