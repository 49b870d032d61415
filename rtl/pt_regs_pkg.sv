// Register file package

package pt_regs_pkg;
  import pt_pkg::*;

  // Register layout
  localparam int unsigned BASE_HI_W = ADDR_W - APB_DATA_W;
  localparam int unsigned PART_MASK_STRIDE = 4;
  localparam int unsigned STASH_STRIDE = 16;

  // CTRL values
  localparam logic [1:0] SLICES_RESET = 2'd2;
  localparam logic [1:0] SLICES_ILLEGAL = 2'd3;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE_BIT = 0;
  localparam int unsigned STATUS_MEM_READY_BIT = 1;
  localparam int unsigned STATUS_IDLE_BIT = 2;
  localparam int unsigned STATUS_EMPTY_BIT = 3;
  localparam int unsigned STATUS_CAR_LIVE_BIT = 4;
  localparam int unsigned STATUS_CAR_BUSY_BIT = 5;
  localparam int unsigned STATUS_MAINT_BUSY_BIT = 6;

  // SC_CFG fields
  localparam int unsigned SCT_LIMIT_LSB = 8;
  localparam int unsigned SCT_LIMIT_W = 3;
  localparam logic [SCT_LIMIT_W-1:0] SCT_LIMIT_MAX = SCT_LIMIT_W'(SCT_K);

  // Interrupt bits
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned IRQ_ERR_BIT = 0;
  localparam int unsigned IRQ_MAINT_BIT = 1;

  // CAR_CTRL and CAR_CMD fields
  localparam int unsigned CAR_WAYS_LSB = 0;
  localparam int unsigned CAR_WAYS_W = 5;
  localparam int unsigned CAR_EXIT_LSB = 8;
  localparam int unsigned CAR_PART_LSB = 12;
  localparam logic [CAR_WAYS_W-1:0] CAR_WAYS_MAX = CAR_WAYS_W'(NUM_WAYS);
  localparam int unsigned CAR_WAY_LOG2 = 15;
  localparam int unsigned CAR_ALIGN_W = $clog2(ADDR_W);

  // Smallest k with 2^k >= ways, for ways of 1 to 16
  function automatic logic [CAR_ALIGN_W-1:0] ceil_log2_ways(input logic [CAR_WAYS_W-1:0] ways);
    logic [CAR_ALIGN_W-1:0] k;
    k = '0;
    for (int unsigned i = 1; i < CAR_WAYS_W; i++) begin
      if ((CAR_WAYS_W'(1) << (i - 1)) < ways) k = CAR_ALIGN_W'(i);
    end
    return k;
  endfunction

  // MAINT_CMD and MAINT_SEL fields
  localparam int unsigned MAINT_OP_LSB = 0;
  localparam int unsigned MAINT_SCOPE_LSB = 4;
  localparam int unsigned MAINT_START_BIT = 8;
  localparam int unsigned MAINT_SEL_PART_LSB = 0;
  localparam int unsigned MAINT_SEL_SET_LSB = 4;
  localparam int unsigned MAINT_SEL_WAY_LSB = 16;
  localparam int unsigned MAINT_SEL_SLICE_LSB = 20;

  // ERR_STATUS, ERR_LOC and ERR_COUNT fields
  localparam int unsigned ERR_VALID_BIT = 0;
  localparam int unsigned ERR_OVERFLOW_BIT = 1;
  localparam int unsigned ERR_KIND_LSB = 2;
  localparam int unsigned ERR_LOC_SLICE_LSB = 0;
  localparam int unsigned ERR_LOC_SET_LSB = 4;
  localparam int unsigned ERR_LOC_WAY_LSB = 16;
  localparam int unsigned ERR_LOC_SYNDROME_LSB = 24;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned ERR_UNCORRECTABLE_LSB = 16;
  localparam int unsigned LINE_LO_W = APB_DATA_W - OFFSET_W;

  // Error sources: four a slice (the data array's older and younger half, tag lookup, fill),
  // then the memory port
  localparam int unsigned ERR_SRC_DATA = 0;
  localparam int unsigned ERR_SRC_DATA_YOUNG = 1;
  localparam int unsigned NUM_ERR_SRC = MAX_SLICES * SLICE_ERR_SRC + 1;
  localparam int unsigned ERR_SRC_MEM = NUM_ERR_SRC - 1;

  // Per-cycle increments of the error counts: up to four words per data report, so 41
  // uncorrectable words, and 32 corrected words
  localparam int unsigned ERR_WORDS_W = 3;
  localparam int unsigned ERR_INC_W = 6;

  // Event counters: at most one event of a kind per slice a cycle
  localparam int unsigned CNT_STRIDE = 16;
  localparam int unsigned CNT_OCCUPANCY_OFFSET = 0;
  localparam int unsigned CNT_MISSES_OFFSET = 4;
  localparam int unsigned CNT_HITS_OFFSET = 8;
  localparam int unsigned EVT_INC_W = $clog2(MAX_SLICES + 1);
  localparam int unsigned OCC_MAX = MAX_SLICES * NUM_SETS * NUM_WAYS;
  localparam int unsigned CNT_CLEAR_BIT = 0;

  // CAR_CMD bits
  localparam int unsigned CAR_ENTER_BIT = 0;
  localparam int unsigned CAR_EXIT_BIT = 1;

  // Cycles a new command shows busy before the controller's own busy flag takes over
  localparam int unsigned LAUNCH_HOLD = 2;

  // Cycles after an ERR_INJ write in which the arming is withheld and a done is ignored. A done
  // of the previous arming can arrive up to six cycles after the write: the arming's drop passes
  // the register file's copy, the slice's capture and the array's own register, and the done
  // comes back through the array's done register and the capture flop here.
  localparam int unsigned INJ_QUIET = 6;

  // ERR_INJ and ERR_INJ_BITS fields
  localparam int unsigned ERR_INJ_W = 5;
  localparam int unsigned INJ_BIT_W = 9;
  localparam int unsigned INJ_BIT_A_LSB = 0;
  localparam int unsigned INJ_BIT_B_LSB = 16;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [OCC_W-1:0] occ_count_t;
  typedef logic [CNT_W-1:0] evt_count_t;

  // CTRL
  typedef struct packed {
    logic       probe_parallel;
    logic       ret_enable;
    logic       policy_plru;
    logic [1:0] slices_log2;
    logic       enable;
  } ctrl_t;

  typedef struct packed {
    logic [SCT_LIMIT_W-1:0] sct_limit;
    logic [ALPHA_W-1:0]     alpha;
  } sc_cfg_t;

  typedef struct packed {
    part_t                 part;
    car_exit_e             exit_mode;
    logic [CAR_WAYS_W-1:0] ways;
  } car_ctrl_t;

  typedef struct packed {
    logic [1:0] scope;
    logic [1:0] op;
  } maint_cmd_t;

  typedef struct packed {
    slice_t slice;
    way_t   way;
    set_t   set;
    part_t  part;
  } maint_sel_t;

  typedef struct packed {
    logic [INJ_BIT_W-1:0] bit_b;
    logic [INJ_BIT_W-1:0] bit_a;
  } inj_bits_t;

  typedef struct packed {
    logic   two_bits;
    slice_t slice;
    logic   tag;
    logic   arm;
  } err_inj_t;


  // STASHr_CFG fields
  localparam int unsigned STASH_BUF_SIZE_LSB = 0;
  localparam int unsigned STASH_HDR_LINES_LSB = 4;
  localparam int unsigned STASH_NUM_BUFS_LSB = 16;
  localparam int unsigned STASH_PART_LSB = 28;
  localparam int unsigned STASH_EN_BIT = 31;

  localparam int unsigned BUF_SIZE_W = 2;
  localparam int unsigned HDR_LINES_W = 4;
  localparam int unsigned NUM_BUFS_W = 11;

  // Smallest ring buffer is 2 KiB
  localparam int unsigned MIN_BUF_LOG2 = 11;
  localparam int unsigned BUF_MASK_W = MIN_BUF_LOG2 + 4;
  localparam logic [HDR_LINES_W-1:0] MAX_HDR_LINES = 4'd8;

endpackage
