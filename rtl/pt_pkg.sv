// Poteau-LLC package

package pt_pkg;

  // Geometry
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned MAX_SLICES = 4;
  localparam int unsigned SLICE_W = 2;
  localparam int unsigned NUM_SETS = 512;
  localparam int unsigned SET_W = 9;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned HALF_W = LINE_W / 2;
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned NUM_PARTS = 8;
  localparam int unsigned PART_W = 3;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_WORDS = 2048;
  localparam int unsigned BANK_ROW_W = 288;

  // AXI subordinate ports
  localparam int unsigned S_DATA_W = 128;
  localparam int unsigned S_STRB_W = S_DATA_W / 8;
  localparam int unsigned S_ID_W = 6;
  localparam int unsigned S_ARUSER_W = 3;
  localparam int unsigned S_AWUSER_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned MAX_RD_OUT = 32;
  localparam int unsigned MAX_WR_OUT = 32;
  localparam int unsigned ROB_LINES = 64;
  localparam int unsigned ROB_W = 6;
  localparam int unsigned WTRK_DEPTH = 32;
  localparam int unsigned WTRK_W = 5;
  localparam int unsigned STASH_PORTS = 3;

  // AXI manager port
  localparam int unsigned M_DATA_W = 256;
  localparam int unsigned M_STRB_W = M_DATA_W / 8;
  localparam int unsigned M_ID_W = 7;
  localparam int unsigned M_RD_OUT = 128;
  localparam int unsigned MEM_WR_SLOTS = 1 << (M_ID_W - SLICE_W);

  // Slice resources
  localparam int unsigned NUM_MSHR = 32;
  localparam int unsigned MSHR_W = 5;
  localparam int unsigned MSHR_TARGETS = 4;
  localparam int unsigned NUM_WBB = 8;
  localparam int unsigned WBB_W = 3;
  localparam int unsigned REPLAY_DEPTH = 8;
  localparam int unsigned SCT_K = 4;
  localparam int unsigned PRESSURE_W = 4;
  localparam int unsigned SCT_COUNT_W = 5;
  localparam int unsigned RETQ_DEPTH = 2;
  localparam int unsigned RETQ_W = 1;
  localparam int unsigned SCT_SLOT_W = 2;
  localparam int unsigned SCT_COUNT_MAX = NUM_WAYS + RETQ_DEPTH;
  localparam int unsigned ALPHA_W = 6;
  localparam int unsigned THRESH_W = PRESSURE_W + ALPHA_W;
  localparam int unsigned SCAN_PER_CYCLE = 8;

  // Set walker: way slots of the walk, then slots that invalidate poisoned clean lines
  localparam int unsigned WALK_SLOTS = 4;
  localparam int unsigned POISON_SLOTS = 6;
  localparam int unsigned WALK_HOLDS = WALK_SLOTS + POISON_SLOTS;
  localparam int unsigned WALK_HOLD_W = 4;

  // Errors and counters: two data-array reports, tag and fill a slice, and up to eight
  // corrected words a slice a cycle
  localparam int unsigned SLICE_ERR_SRC = 4;
  localparam int unsigned CORRECTED_W = 4;
  localparam int unsigned SYNDROME_W = 8;
  localparam int unsigned OCC_W = $clog2(MAX_SLICES * NUM_SETS * NUM_WAYS + 1);
  localparam int unsigned CNT_W = 32;

  // Data array timing seen by the slice pipeline
  localparam int unsigned DATA_RD_LAT = 3;
  localparam int unsigned DATA_RD_BUSY = 2;
  localparam int unsigned DATA_WR_BUSY = 2;
  localparam int unsigned DATA_RMW_BUSY = 5;

  // Initialization walk
  localparam int unsigned INIT_CYCLES = NUM_SETS;

  // Slice boundary. A credit leaves the sender when it loads its drive flop and is back five
  // cycles later at the earliest (receiver capture, pop from the bypass, credit flop, sender
  // capture, count), so a channel that runs at one transfer a cycle needs at least five.
  localparam int unsigned CREDIT_LOOP = 5;
  localparam int unsigned REQ_CREDITS = 6;
  localparam int unsigned RD_CREDITS = 6;
  localparam int unsigned WACK_CREDITS = 4;
  localparam int unsigned MRD_CREDITS = 4;
  localparam int unsigned WB_CREDITS = 4;

  // Register stages of the block reset in front of every unit
  localparam int unsigned RESET_STAGES = 2;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // AXI encodings
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // Scalar types
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [WBB_W-1:0] wbb_idx_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [HALF_W-1:0] half_data_t;
  typedef logic [WORDS_PER_LINE-1:0] word_flags_t;

  // Address fields
  function automatic set_t addr_set(input line_addr_t addr);
    return addr[SET_W-1:0];
  endfunction

  function automatic tag_t addr_tag(input line_addr_t addr);
    return addr[LINE_ADDR_W-1:SET_W];
  endfunction

  function automatic logic [BANK_W-1:0] addr_bank(input line_addr_t addr);
    return addr[BANK_W-1:0];
  endfunction

  // Slice hash over the line address (PA[39:6]); slices_log2 is 0, 1 or 2
  function automatic slice_t slice_hash(input line_addr_t addr, input logic [1:0] slices_log2);
    logic [1:0] fold2;
    logic fold1;
    slice_t slice;
    fold2 = '0;
    for (int i = 11; i < LINE_ADDR_W; i += 2) begin
      fold2[0] ^= addr[i];
      if (i + 1 < LINE_ADDR_W) fold2[1] ^= addr[i+1];
    end
    fold1 = ^addr[LINE_ADDR_W-1:10];
    unique case (slices_log2)
      2'd2: slice = addr[1:0] ^ addr[10:9] ^ fold2;
      2'd1: slice = {1'b0, addr[0] ^ addr[9] ^ fold1};
      default: slice = '0;
    endcase
    return slice;
  endfunction

  // Line request kinds
  typedef enum logic [2:0] {
    REQ_READ = 3'd0,
    REQ_WRITE = 3'd1,
    REQ_WRITE_NA = 3'd2,
    REQ_STASH = 3'd3,
    REQ_CLEAN = 3'd4,
    REQ_INVAL = 3'd5,
    REQ_CLEAN_INVAL = 3'd6
  } req_kind_e;

  // Ingress to slice. not_ready marks a line of a burst whose address was accepted while
  // memory was not ready.
  typedef struct packed {
    req_kind_e kind;
    line_addr_t addr;
    part_t part;
    port_t port;
    logic [ROB_W-1:0] tag;
    logic not_ready;
    line_mask_t wmask;
    line_data_t wdata;
  } line_req_t;

  // Slice to ingress, read data in 256-bit halves; err is per 128-bit beat
  typedef struct packed {
    port_t port;
    logic [ROB_W-1:0] slot;
    logic half;
    logic [1:0] err;
    half_data_t data;
  } rd_resp_t;

  // Slice to ingress, write commit
  typedef struct packed {
    port_t port;
    logic [WTRK_W-1:0] idx;
    logic err;
  } wr_ack_t;

  // Slice to memory port
  typedef struct packed {
    mshr_idx_t idx;
    line_addr_t addr;
  } mem_rd_t;

  // Memory port to slice, one 256-bit beat of a fill
  typedef struct packed {
    mshr_idx_t idx;
    logic beat;
    logic err;
    half_data_t data;
  } mem_fill_t;

  // Write-back: a whole or strobed line for memory
  typedef struct packed {
    line_addr_t addr;
    line_mask_t mask;
    word_flags_t poison;
    line_data_t data;
  } wb_entry_t;

  // Pipeline to MSHR file, issued from P3
  // MCMD_PROBE_HIT and MCMD_PROBE_MISS end the probing state of entry idx: a hit drops the
  // entry (after discarding a fill already requested), a miss makes it an ordinary miss.
  // MCMD_FWD announces a victim forwarded into entry idx; its halves follow on the forward port.
  typedef enum logic [2:0] {
    MCMD_ALLOC = 3'd0,
    MCMD_MERGE_RD = 3'd1,
    MCMD_MERGE_WR = 3'd2,
    MCMD_PROBE_HIT = 3'd3,
    MCMD_PROBE_MISS = 3'd4,
    MCMD_FWD = 3'd5
  } mshr_cmd_e;

  typedef struct packed {
    mshr_cmd_e cmd;
    mshr_idx_t idx;
    req_kind_e kind;
    line_addr_t addr;
    part_t part;
    logic noalloc;
    logic mem_err;
    logic probing;
    logic read_now;
    port_t port;
    logic [ROB_W-1:0] tag;
    line_mask_t wmask;
    line_data_t wdata;
  } mshr_cmd_t;

  // MSHR file to pipeline: passes it needs
  typedef enum logic [1:0] {
    MOP_SELECT = 2'd0,
    MOP_INSTALL = 2'd1
  } mop_kind_e;

  // An install pass carries what its select pass returned about the line it displaces
  typedef struct packed {
    logic valid;
    logic retained;
    set_t src_set;
    part_t part;
  } victim_info_t;

  typedef struct packed {
    mop_kind_e kind;
    mshr_idx_t idx;
    line_addr_t addr;
    part_t part;
    way_t way;
    logic dirty;
    word_flags_t poison;
    victim_info_t victim;
    line_data_t data;
  } mop_t;

  // Pipeline to MSHR file: outcome of its passes, from P3
  typedef enum logic [2:0] {
    MRES_SELECTED = 3'd0,
    MRES_NO_WAY = 3'd1,
    MRES_RETRY = 3'd2,
    MRES_INSTALLED = 3'd3,
    MRES_REJECTED = 3'd4
  } mres_kind_e;

  typedef struct packed {
    mres_kind_e kind;
    mshr_idx_t idx;
    way_t way;
    logic victim_valid;
    line_addr_t victim_addr;
    victim_info_t victim;
  } mres_t;

  // Pipeline to data array
  typedef enum logic [1:0] {
    DOP_READ = 2'd0,
    DOP_WRITE = 2'd1,
    DOP_WRITE_PARTIAL = 2'd2
  } dop_kind_e;

  // Read destinations: a read target, the write-back buffer, the retention queue (slot holds
  // the queue entry) or an MSHR that takes a forwarded victim (slot holds the MSHR)
  typedef enum logic [1:0] {
    DDST_RESP = 2'd0,
    DDST_VICTIM = 2'd1,
    DDST_RETQ = 2'd2,
    DDST_FWD = 2'd3
  } ddst_e;

  // addr is the line held in (set, way), for the error log; dirty is carried to the result.
  // writeback sends a forwarded victim to the write-back buffer as well.
  typedef struct packed {
    dop_kind_e kind;
    set_t set;
    way_t way;
    line_addr_t addr;
    ddst_e dst;
    port_t port;
    logic [ROB_W-1:0] slot;
    logic dirty;
    logic writeback;
    word_flags_t poison;
    line_mask_t wmask;
    line_data_t wdata;
  } dop_t;

  // Data array to pipeline, one corrected half per cycle
  typedef struct packed {
    ddst_e dst;
    port_t port;
    logic [ROB_W-1:0] slot;
    logic dirty;
    logic writeback;
    logic half;
    logic [WORDS_PER_LINE/2-1:0] poison;
    logic [WORDS_PER_LINE/2-1:0] corrected;
    half_data_t data;
  } dres_t;

  // Tag entry as stored: tag parity, SECDED over the meta fields
  typedef struct packed {
    logic valid;
    logic retained;
    set_t src_set;
    part_t part;
  } tag_meta_t;

  localparam int unsigned TAG_META_W = $bits(tag_meta_t);
  localparam int unsigned TAG_META_ECC_W = 6;

  typedef struct packed {
    tag_t tag;
    logic tag_parity;
    tag_meta_t meta;
    logic [TAG_META_ECC_W-1:0] meta_ecc;
  } tag_entry_t;

  localparam int unsigned TAG_ENTRY_W = $bits(tag_entry_t);

  // Replacement state per set: SRRIP uses 2 bits a way, tree-PLRU the low 15 bits
  localparam int unsigned REPL_W = 2 * NUM_WAYS;
  typedef logic [REPL_W-1:0] repl_state_t;

  typedef struct packed {
    way_mask_t dirty;
    repl_state_t repl;
  } set_state_t;

  // CAR exit modes
  typedef enum logic [1:0] {
    CAR_EXIT_KEEP = 2'd0,
    CAR_EXIT_FLUSH = 2'd1,
    CAR_EXIT_DISCARD = 2'd2
  } car_exit_e;

  // Set-cooperation table: one row of SCT_K pointer slots per set
  typedef logic [SCT_COUNT_W-1:0] sct_count_t;
  typedef logic [PRESSURE_W-1:0] pressure_t;

  typedef struct packed {
    logic valid;
    set_t dest;
    sct_count_t count;
  } sct_slot_t;

  typedef sct_slot_t [SCT_K-1:0] sct_row_t;

  // Registered results of the last completed pressure sweep
  typedef struct packed {
    pressure_t min;
    pressure_t max;
    logic [THRESH_W-1:0] hpt64;
    logic [THRESH_W-1:0] lpt64;
    set_t [SCT_K-1:0] low_set;
  } sc_sweep_t;

  // Retention decision for a victim
  typedef struct packed {
    logic retain;
    logic new_ptr;
    logic [SCT_SLOT_W-1:0] slot;
    set_t dest;
  } sc_decision_t;

  // Retention queue entry: the victim L of source set src_set, bound for dest
  typedef struct packed {
    line_addr_t addr;
    set_t src_set;
    set_t dest;
    logic [SCT_SLOT_W-1:0] slot;
    part_t part;
    logic dirty;
  } retq_push_t;

  // Retention queue to pipeline: its select and install passes on the destination set
  typedef struct packed {
    mop_kind_e kind;
    logic [RETQ_W-1:0] idx;
    line_addr_t addr;
    set_t src_set;
    set_t dest;
    logic [SCT_SLOT_W-1:0] slot;
    part_t part;
    way_t way;
    logic dirty;
    word_flags_t poison;
    victim_info_t victim;
    line_data_t data;
  } retq_pass_t;

  // Forwarded victim half into an MSHR
  typedef struct packed {
    mshr_idx_t idx;
    logic half;
    logic dirty;
    logic [WORDS_PER_LINE/2-1:0] poison;
    half_data_t data;
  } mshr_fwd_t;

  // Set-walker operations on one (set, way); see the microarchitecture
  typedef enum logic [2:0] {
    WOP_INSPECT = 3'd0,
    WOP_CLEAN = 3'd1,
    WOP_INVAL = 3'd2,
    WOP_PRESET = 3'd3
  } wop_kind_e;

  typedef struct packed {
    wop_kind_e kind;
    logic [WALK_HOLD_W-1:0] hold;
    set_t set;
    way_t way;
    logic writeback;
    victim_info_t entry;
    line_addr_t addr;
    part_t part;
  } walk_op_t;

  // WRES_ERROR answers an inspection whose entry has a tag error, which is logged
  typedef enum logic [1:0] {
    WRES_DONE = 2'd0,
    WRES_BUSY = 2'd1,
    WRES_RETRY = 2'd2,
    WRES_ERROR = 2'd3
  } wres_kind_e;

  // readout marks a clean or invalidation that read its line out to the write-back buffer
  typedef struct packed {
    wres_kind_e kind;
    logic [WALK_HOLD_W-1:0] hold;
    logic readout;
    victim_info_t entry;
    tag_t tag;
    logic dirty;
    sct_row_t sct;
  } walk_res_t;

  // Read of a line that found an uncorrectable word, for its invalidation if it is clean
  typedef struct packed {
    set_t set;
    way_t way;
    line_addr_t addr;
  } poison_rep_t;

  // Controller to set walker
  typedef enum logic [2:0] {
    WCMD_MAINT = 3'd0,
    WCMD_CAR_ENTER = 3'd1,
    WCMD_CAR_FLUSH = 3'd2,
    WCMD_CAR_DISCARD = 3'd3
  } wcmd_kind_e;

  typedef enum logic [1:0] {
    MSCOPE_RANGE = 2'd0,
    MSCOPE_PART = 2'd1,
    MSCOPE_SETWAY = 2'd2,
    MSCOPE_ALL = 2'd3
  } maint_scope_e;

  // OP: 1 clean, 2 invalidate, 3 clean and invalidate
  typedef struct packed {
    wcmd_kind_e kind;
    logic [1:0] op;
    maint_scope_e scope;
    line_addr_t start;
    line_addr_t last;
    part_t part;
    slice_t slice;
    set_t set;
    way_t way;
    logic [WAY_W:0] car_ways;
    line_addr_t car_base;
    part_t car_part;
    logic [1:0] slices_log2;
    logic writeback;
  } walk_cmd_t;

  // Registers to controller
  typedef struct packed {
    logic maint_start;
    logic car_enter;
    logic car_exit;
    walk_cmd_t cmd;
    car_exit_e exit_mode;
  } maint_req_t;

  // Controller to registers and slices
  typedef struct packed {
    logic maint_busy;
    logic car_busy;
    logic car_live;
    logic done;
    way_mask_t lock_mask;
    logic noretain;
  } maint_status_t;

  // Error reports; KIND as in ERR_STATUS
  typedef enum logic [1:0] {
    ERR_DATA_UE = 2'd0,
    ERR_TAG = 2'd1,
    ERR_MEM_READ = 2'd2,
    ERR_MEM_WRITE = 2'd3
  } err_kind_e;

  typedef struct packed {
    err_kind_e kind;
    slice_t slice;
    set_t set;
    way_t way;
    line_addr_t addr;
    logic [SYNDROME_W-1:0] syndrome;
  } err_rep_t;

  // Error injection armed for one slice
  typedef struct packed {
    logic arm;
    logic tag;
    logic two_bits;
    logic [8:0] bit_a;
    logic [8:0] bit_b;
  } inj_t;

  // Counter events of one slice, from its decisions at P3
  typedef struct packed {
    logic hit;
    logic miss;
    part_t access_part;
    logic occ_inc;
    part_t inc_part;
    logic occ_dec;
    part_t dec_part;
    logic ret_insert;
    logic ret_hit;
  } slice_evt_t;

  // Stash ring window of one radio port
  typedef struct packed {
    logic enable;
    logic [ADDR_W-1:0] base;
    logic [1:0] buf_size;
    logic [3:0] hdr_lines;
    logic [10:0] num_bufs;
    part_t part;
  } stash_win_t;

  // Run-time configuration from the register file. lock_mask is the set of locked ways (zero
  // when none is locked), car_live marks a live CAR window, and noretain holds off new
  // retentions while a maintenance or CAR walk runs.
  typedef struct packed {
    logic enable;
    logic [1:0] slices_log2;
    logic policy_plru;
    logic ret_enable;
    logic probe_parallel;
    logic [5:0] alpha;
    logic [2:0] sct_limit;
    way_mask_t [NUM_PARTS-1:0] part_mask;
    logic car_live;
    logic [ADDR_W-1:0] car_base;
    logic [ADDR_W-1:0] car_size;
    way_mask_t lock_mask;
    logic noretain;
    part_t car_part;
    stash_win_t [STASH_PORTS-1:0] stash;
  } cfg_t;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_SC_CFG = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_PART_MASK0 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CAR_CTRL = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CAR_BASE_LO = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CAR_BASE_HI = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CAR_CMD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_START_LO = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_START_HI = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_END_LO = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_END_HI = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_SEL = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_STASH0_BASE_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_STASH0_BASE_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_STASH0_CFG = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOC = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INJ = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INJ_BITS = 12'h144;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RET_INSERTS = 12'h280;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RET_HITS = 12'h284;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLEAR = 12'h28C;

  localparam logic [31:0] ID_VALUE = 32'h5054_4C43;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [5:0] ALPHA_RESET = 6'd13;

endpackage
