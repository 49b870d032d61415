// Slice pipeline package

package pt_slice_pkg;
  import pt_pkg::*;

  // Replay queue
  localparam int unsigned REPLAY_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned REPLAY_BACKOFF = 6;
  localparam int unsigned BACKOFF_W = 3;

  // Return and write-ack queues
  localparam int unsigned RETURN_DEPTH = 16;
  localparam int unsigned RETURN_CNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int unsigned WACK_DEPTH = 8;

  // Bank busy counters hold the cycles left after the command cycle
  localparam int unsigned BUSY_W = 3;

  // Valid line count of one slice
  localparam int unsigned LINE_COUNT_W = $clog2(NUM_SETS * NUM_WAYS + 1);

  // Hamming check bits over the 14 meta bits; the code adds an overall parity bit
  localparam int unsigned META_CHECK_W = TAG_META_ECC_W - 1;

  typedef tag_entry_t slice_tag_t;

  localparam int unsigned SLICE_TAG_W = $bits(slice_tag_t);

  // Retention record stored beside each tag entry, outside its parity and meta code, so that a
  // tag error never loses the source of a retained line
  typedef struct packed {
    logic retained;
    set_t src_set;
  } tag_record_t;

  localparam int unsigned TAG_RECORD_W = $bits(tag_record_t);

  // Code positions of the meta bits, skipping the powers of two
  localparam logic [TAG_META_W-1:0][META_CHECK_W-1:0] META_POS = {
    5'd19, 5'd18, 5'd17, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11, 5'd10, 5'd9, 5'd7, 5'd6, 5'd5, 5'd3
  };

  function automatic logic [META_CHECK_W-1:0] meta_check(input tag_meta_t meta);
    logic [  TAG_META_W-1:0] bits;
    logic [META_CHECK_W-1:0] check;
    bits  = meta;
    check = '0;
    for (int i = 0; i < TAG_META_W; i++) begin
      for (int j = 0; j < META_CHECK_W; j++) begin
        if (META_POS[i][j]) check[j] ^= bits[i];
      end
    end
    return check;
  endfunction

  // Build a stored tag entry with its parity and meta code
  function automatic slice_tag_t tag_encode(input tag_t tag, input tag_meta_t meta);
    slice_tag_t                    entry;
    logic       [META_CHECK_W-1:0] check;
    check            = meta_check(meta);
    entry.tag        = tag;
    entry.tag_parity = ^tag;
    entry.meta       = meta;
    entry.meta_ecc   = {^{meta, check}, check};
    return entry;
  endfunction

  // Stored tag and syndrome of a failing entry, for its error report
  typedef struct packed {
    tag_t                  tag;
    logic [SYNDROME_W-1:0] syndrome;
  } tag_err_t;

  // Pipeline pass kinds. Select and install passes come from an MSHR or, with retq set, from
  // the retention queue.
  typedef enum logic [2:0] {
    PASS_REQ     = 3'd0,
    PASS_SELECT  = 3'd1,
    PASS_INSTALL = 3'd2,
    PASS_INIT    = 3'd3,
    PASS_INVAL   = 3'd4,
    PASS_PROBE   = 3'd5,
    PASS_WALK    = 3'd6
  } pass_kind_e;

  // Victim read-outs on their way to the WBB
  localparam int unsigned READOUT_DEPTH = 4;

  // Probe queue
  localparam int unsigned PROBE_DEPTH = 2;
  localparam int unsigned PROBE_W = 1;

  // State kept per set in the state RAM: the valid bit and stored partition of every way (so
  // that a tag entry with an uncorrectable meta code is removed exactly), dirty bits and the
  // replacement state
  typedef struct packed {
    way_mask_t            valid;
    part_t [NUM_WAYS-1:0] part;
    way_mask_t            dirty;
    repl_state_t          repl;
  } slice_state_t;

  localparam int unsigned SLICE_STATE_W = $bits(slice_state_t);

  // One operation in P0 to P3. set is the set the pass reads or writes; addr is the line the
  // pass works on (a probe's home line, a retained line's own address, the walker's line).
  // sct_set is the SCT row the pass reads at P1. victim describes the line a pass removes: the
  // displaced line of an install, the entry of a walker invalidation, the erroneous entry of a
  // tag-error invalidation. not_ready is the request's own flag, zero for every other pass.
  typedef struct packed {
    pass_kind_e             kind;
    logic                   retq;
    set_t                   set;
    line_addr_t             addr;
    req_kind_e              req_kind;
    part_t                  part;
    port_t                  port;
    logic [ROB_W-1:0]       tag;
    logic                   not_ready;
    mshr_idx_t              mshr;
    way_t                   way;
    logic                   dirty;
    logic                   from_replay;
    logic [REPLAY_W-1:0]    replay_idx;
    set_t                   sct_set;
    victim_info_t           victim;
    logic [PROBE_W-1:0]     probe_idx;
    logic                   probe_first;
    logic                   probe_last;
    wop_kind_e              wop;
    logic [WALK_HOLD_W-1:0] hold;
    logic                   writeback;
    word_flags_t            poison;
    line_mask_t             wmask;
    line_data_t             data;
  } pass_t;

  // Pass in P3 with its lookup results
  typedef struct packed {
    pass_t                 pass;
    logic                  hit;
    way_t                  hit_way;
    logic                  victim_found;
    way_t                  victim_way;
    repl_state_t           victim_repl;
    slice_state_t          state;
    logic                  mshr_hit;
    mshr_idx_t             mshr_idx;
    logic                  mshr_live;
    logic                  victim_hit;
    logic                  wbb_hit;
    logic                  replay_hit;
    logic                  retq_hit;
    logic                  hold_hit;
    logic                  older_p2;
    logic                  older_p3;
    logic                  install_ok;
    logic                  inval_done;
    logic                  way_resv;
    logic                  entry_err;
    logic                  part_empty;
    sct_row_t              sct;
    pressure_t             src_p;
    pressure_t [SCT_K-1:0] dest_p;
  } stage3_t;

  function automatic line_addr_t addr_line(input logic [ADDR_W-1:0] addr);
    return line_addr_t'(addr >> OFFSET_W);
  endfunction

  function automatic logic is_access(input req_kind_e kind);
    return kind inside {REQ_READ, REQ_WRITE, REQ_WRITE_NA, REQ_STASH};
  endfunction

  function automatic logic is_write(input req_kind_e kind);
    return kind inside {REQ_WRITE, REQ_WRITE_NA, REQ_STASH};
  endfunction

  // Candidate ways of a partition, without locked ways. The lock mask is zero while no way is
  // locked, and covers CAR entry, the live window and a flush or discard exit.
  function automatic way_mask_t alloc_ways(input way_mask_t part_mask, input way_mask_t lock_mask);
    return part_mask & ~lock_mask;
  endfunction

  // Data-array resources a pass takes at P0: bank cycles from the command cycle (zero for
  // none), the read return for two cycles, two return-queue slots, a write-ack slot and WBB
  // room held from P0
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [BUSY_W-1:0] busy;
    logic              reads;
    logic              slots;
    logic              wack;
    logic              wbb;
  } pass_need_t;

  function automatic logic [BUSY_W-1:0] access_busy(input req_kind_e kind, input logic full_line);
    logic [BUSY_W-1:0] busy;
    busy = '0;
    if (kind == REQ_READ) begin
      busy = BUSY_W'(DATA_RD_BUSY);
    end else if (is_write(kind)) begin
      busy = full_line ? BUSY_W'(DATA_WR_BUSY) : BUSY_W'(DATA_RMW_BUSY);
    end
    return busy;
  endfunction

  // Only the fields that decide the resources are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pass_need_t pass_need(input pass_t pass);
    pass_need_t need;
    need      = '0;
    need.bank = pass.set[BANK_W-1:0];
    unique case (pass.kind)
      PASS_REQ, PASS_PROBE: begin
        need.busy  = access_busy(pass.req_kind, &pass.wmask);
        need.reads = pass.req_kind == REQ_READ;
        need.slots = pass.req_kind == REQ_READ;
        need.wack  = pass.kind == PASS_REQ && is_write(pass.req_kind);
      end
      PASS_SELECT: begin
        need.busy  = BUSY_W'(DATA_RD_BUSY);
        need.reads = 1'b1;
      end
      PASS_INSTALL: need.busy = BUSY_W'(DATA_WR_BUSY);
      PASS_WALK: begin
        unique case (pass.wop)
          WOP_CLEAN: begin
            need.busy  = BUSY_W'(DATA_RD_BUSY);
            need.reads = 1'b1;
          end
          WOP_INVAL: begin
            if (pass.writeback) begin
              need.busy  = BUSY_W'(DATA_RD_BUSY);
              need.reads = 1'b1;
              need.wbb   = 1'b1;
            end
          end
          WOP_PRESET: need.busy = BUSY_W'(DATA_WR_BUSY);
          default:    ;
        endcase
      end
      default:      ;
    endcase
    return need;
  endfunction

  // Resources of a line request, as pass_need gives them for its pass
  function automatic pass_need_t req_need(input line_req_t req);
    pass_need_t need;
    need       = '0;
    need.bank  = addr_bank(req.addr);
    need.busy  = access_busy(req.kind, &req.wmask);
    need.reads = req.kind == REQ_READ;
    need.slots = req.kind == REQ_READ;
    need.wack  = is_write(req.kind);
    return need;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
