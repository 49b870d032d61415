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

  // Data array timing seen by the slice pipeline
  localparam int unsigned DATA_RD_LAT = 3;
  localparam int unsigned DATA_RD_BUSY = 2;
  localparam int unsigned DATA_WR_BUSY = 2;
  localparam int unsigned DATA_RMW_BUSY = 5;

  // Initialization walk
  localparam int unsigned INIT_CYCLES = NUM_SETS;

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

  // Ingress to slice
  typedef struct packed {
    req_kind_e kind;
    line_addr_t addr;
    part_t part;
    port_t port;
    logic [ROB_W-1:0] tag;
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
  typedef enum logic [1:0] {
    MCMD_ALLOC = 2'd0,
    MCMD_MERGE_RD = 2'd1,
    MCMD_MERGE_WR = 2'd2
  } mshr_cmd_e;

  typedef struct packed {
    mshr_cmd_e cmd;
    mshr_idx_t idx;
    req_kind_e kind;
    line_addr_t addr;
    part_t part;
    logic noalloc;
    logic mem_err;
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

  typedef struct packed {
    mop_kind_e kind;
    mshr_idx_t idx;
    line_addr_t addr;
    part_t part;
    way_t way;
    logic dirty;
    word_flags_t poison;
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
  } mres_t;

  // Pipeline to data array
  typedef enum logic [1:0] {
    DOP_READ = 2'd0,
    DOP_WRITE = 2'd1,
    DOP_WRITE_PARTIAL = 2'd2
  } dop_kind_e;

  typedef enum logic [0:0] {
    DDST_RESP = 1'b0,
    DDST_VICTIM = 1'b1
  } ddst_e;

  typedef struct packed {
    dop_kind_e kind;
    set_t set;
    way_t way;
    ddst_e dst;
    port_t port;
    logic [ROB_W-1:0] slot;
    word_flags_t poison;
    line_mask_t wmask;
    line_data_t wdata;
  } dop_t;

  // Data array to pipeline, one corrected half per cycle
  typedef struct packed {
    ddst_e dst;
    port_t port;
    logic [ROB_W-1:0] slot;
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

  // Stash ring window of one radio port
  typedef struct packed {
    logic enable;
    logic [ADDR_W-1:0] base;
    logic [1:0] buf_size;
    logic [3:0] hdr_lines;
    logic [10:0] num_bufs;
    part_t part;
  } stash_win_t;

  // CAR exit modes
  typedef enum logic [1:0] {
    CAR_EXIT_KEEP = 2'd0,
    CAR_EXIT_FLUSH = 2'd1,
    CAR_EXIT_DISCARD = 2'd2
  } car_exit_e;

  // Run-time configuration from the register file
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
