// Set walker and controller testbench

module pt_walker_tb;
  import pt_pkg::*;
  import pt_walk_pkg::*;

  // The testbench keeps its own state in one clock process, updated in order.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam int unsigned MAX_ERRORS = 20;
  localparam longint unsigned CMD_LIMIT = 400000;
  localparam tag_t POOL_TAG = 25'h0_1000;
  localparam int unsigned POOL_TAGS = 16;
  localparam line_addr_t WINDOW_AREA = 34'h1_0000_0000;
  localparam longint NEVER = 64'h1000_0000_0000_0000;
  localparam int PASS_MARGIN = 4;
  localparam int PASS_END_MARGIN = 8;
  localparam int READY_MARGIN = 4;

  // Write-back of a dirty line that a CAR entry removes
  localparam int WB_NEVER = 0;
  localparam int WB_MUST = 1;
  localparam int WB_EITHER = 2;

  typedef struct packed {
    logic  valid;
    logic  retained;
    set_t  src;
    part_t part;
    tag_t  tag;
    logic  dirty;
  } line_t;

  typedef struct packed {
    wcmd_kind_e   kind;
    logic [1:0]   op;
    maint_scope_e scope;
    line_addr_t   start;
    line_addr_t   last;
    part_t        part;
    set_t         set;
    way_t         way;
    slice_t       slice;
  } tcmd_t;

  typedef struct {
    walk_op_t op;
    longint   due;
  } pend_op_t;

  typedef struct {
    int         id;
    longint     due;
    line_addr_t addr;
  } wbb_push_t;

  // Settings (plusargs)
  int unsigned                                      seed;
  int unsigned                                      slices_log2;
  int unsigned                                      car_ways;
  int unsigned                                      exit_mode;
  int unsigned                                      num_maint;
  int unsigned                                      busy_pct;
  int unsigned                                      retry_pct;
  int unsigned                                      ready_pct;
  int unsigned                                      max_latency;
  int unsigned                                      mem_ready_at_entry;
  int                                               ready_rise_set;
  int unsigned                                      overlap;
  int unsigned                                      density;
  int unsigned                                      reset_walk_at;
  int unsigned                                      tag_err_pml;
  int unsigned                                      exit_during;
  int                                               exit_scope;
  int unsigned                                      exit_first;

  // Design signals
  logic                                             clk;
  logic                                             rst_n;
  logic                                             mem_ready;
  maint_req_t                                       req;
  maint_status_t                                    status;
  logic          [  MAX_SLICES-1:0]                 walk_start;
  walk_cmd_t                                        walk_cmd;
  logic          [  MAX_SLICES-1:0]                 walk_busy;
  logic          [  MAX_SLICES-1:0]                 walk_done;
  logic          [MEM_WR_SLOTS-1:0]                 wr_busy;
  logic          [MEM_WR_SLOTS-1:0]                 wr_free;
  way_mask_t                                        lock_path          [2];
  way_mask_t                                        lock_seen;
  logic                                             live_path          [2];
  logic                                             live_seen;
  way_mask_t                                        skip_seen;

  logic          [  MAX_SLICES-1:0]                 wop_valid;
  logic          [  MAX_SLICES-1:0]                 wop_ready;
  walk_op_t      [  MAX_SLICES-1:0]                 wop;
  logic          [  MAX_SLICES-1:0]                 wres_valid;
  walk_res_t     [  MAX_SLICES-1:0]                 wres;
  logic          [  MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_valid;
  set_t          [  MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_set;
  way_t          [  MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_way;
  logic          [  MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_addr_valid;
  line_addr_t    [  MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_addr;
  logic          [  MAX_SLICES-1:0][  NUM_MSHR-1:0] mshr_busy;
  logic          [  MAX_SLICES-1:0][  NUM_MSHR-1:0] mshr_free;
  logic          [  MAX_SLICES-1:0]                 retq_empty;
  logic          [  MAX_SLICES-1:0][       WBB_W:0] wbb_count;
  logic          [  MAX_SLICES-1:0]                 wbb_free;

  pt_maint_ctrl u_ctrl (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_mem_ready  (mem_ready),
    .i_slices_log2(2'(slices_log2)),
    .i_req        (req),
    .o_status     (status),
    .o_walk_start (walk_start),
    .o_walk_cmd   (walk_cmd),
    .i_walk_busy  (walk_busy),
    .i_walk_done  (walk_done),
    .i_wr_busy    (wr_busy),
    .i_wr_free    (wr_free)
  );

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice
    pt_set_walker u_walker (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_slice_id       (slice_t'(s)),
      .i_mem_ready      (mem_ready),
      .i_car_live       (live_seen),
      .i_lock_mask      (lock_seen),
      .i_start          (walk_start[s]),
      .i_cmd            (walk_cmd),
      .o_busy           (walk_busy[s]),
      .o_done           (walk_done[s]),
      .o_wop_valid      (wop_valid[s]),
      .i_wop_ready      (wop_ready[s]),
      .o_wop            (wop[s]),
      .i_wres_valid     (wres_valid[s]),
      .i_wres           (wres[s]),
      .o_hold_valid     (hold_valid[s]),
      .o_hold_set       (hold_set[s]),
      .o_hold_way       (hold_way[s]),
      .o_hold_addr_valid(hold_addr_valid[s]),
      .o_hold_addr      (hold_addr[s]),
      .i_mshr_busy      (mshr_busy[s]),
      .i_mshr_free      (mshr_free[s]),
      .i_retq_empty     (retq_empty[s]),
      .i_wbb_count      (wbb_count[s]),
      .i_wbb_free       (wbb_free[s]),
      .i_wb_push_valid  (wb_push_valid[s]),
      .i_wb_push_addr   (wb_push_addr[s]),
      .i_read_grant     (rd_grant[s]),
      .i_read_release   (rd_release[s]),
      .i_read_done      (rd_done[s]),
      .i_poison_valid   (psn_valid[s]),
      .i_poison         (psn[s]),
      .o_read_hold      (rd_hold[s]),
      .o_poison_idle    (psn_idle[s])
    );
  end

  // The lock mask and CAR live reach a slice's walker in the cycle a walk start given with
  // them does, two cycles after the controller's status
  always_ff @(posedge clk) begin
    lock_path[0] <= status.lock_mask;
    lock_path[1] <= lock_path[0];
    live_path[0] <= status.car_live;
    live_path[1] <= live_path[0];
  end

  assign lock_seen = lock_path[1];
  assign live_seen = live_path[1];

  // Maintenance leaves a way alone only while it is locked and CAR is live
  assign skip_seen = live_seen ? lock_seen : '0;

  // Reads of the stand-in slices and the poisoned lines they report
  typedef struct {
    bit     at_p3;
    longint due;
  } tb_read_t;

  logic        [MAX_SLICES-1:0] wb_push_valid;
  line_addr_t  [MAX_SLICES-1:0] wb_push_addr;
  int                           wb_unseen       [  MAX_SLICES] [line_addr_t];
  logic        [MAX_SLICES-1:0] rd_grant;
  logic        [MAX_SLICES-1:0] rd_release;
  logic        [MAX_SLICES-1:0] rd_done;
  logic        [MAX_SLICES-1:0] rd_hold;
  logic        [MAX_SLICES-1:0] psn_valid;
  poison_rep_t [MAX_SLICES-1:0] psn;
  logic        [MAX_SLICES-1:0] psn_idle;
  bit                           psn_grants;
  tb_read_t                     rd_q            [  MAX_SLICES] [          $];
  longint                       next_grant      [  MAX_SLICES];
  bit                           psn_expect      [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  line_t                        psn_prior       [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  bit                           psn_reported    [  MAX_SLICES] [line_addr_t];
  int                           psn_reports;
  int                           psn_invals;
  int                           rd_holds;

  // Slice images
  line_t                        img             [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  bit                           tag_err         [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  bit                           start_err       [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  line_t                        start_img       [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  sct_row_t                     sct             [  MAX_SLICES] [   NUM_SETS];
  sct_row_t                     start_sct       [  MAX_SLICES] [   NUM_SETS];
  bit                           used            [  MAX_SLICES] [line_addr_t];

  // Stand-in pipelines
  pend_op_t                     pend            [  MAX_SLICES] [          $];
  longint                       last_due        [  MAX_SLICES];
  int                           outstanding     [  MAX_SLICES] [ WALK_HOLDS];
  logic        [WALK_HOLDS-1:0] prev_hold_valid [  MAX_SLICES];
  set_t                         prev_hold_set   [  MAX_SLICES] [ WALK_HOLDS];
  way_t                         prev_hold_way   [  MAX_SLICES] [ WALK_HOLDS];
  logic        [WALK_HOLDS-1:0] prev_addr_valid [  MAX_SLICES];
  line_addr_t                   prev_addr       [  MAX_SLICES] [ WALK_HOLDS];
  bit                           inspected       [  MAX_SLICES] [   NUM_SETS];

  // Write-backs and writes in flight
  int                           wbb_q           [  MAX_SLICES] [          $];
  wbb_push_t                    wbb_pend        [  MAX_SLICES] [          $];
  longint                       entry_created   [           $];
  bit                           entry_walker    [           $];
  bit                           entry_b         [           $];
  int                           table_id        [MEM_WR_SLOTS];
  longint                       table_due       [MEM_WR_SLOTS];
  bit                           table_used      [MEM_WR_SLOTS];
  int                           table_insert    [           $];
  line_addr_t                   exp_wb          [           $];
  line_t                        exp_img         [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  bit                           seed_request;
  line_addr_t                   act_wb          [           $];

  // Drains in the slices
  longint                       mshr_due        [  MAX_SLICES] [   NUM_MSHR];
  logic        [  NUM_MSHR-1:0] start_busy      [  MAX_SLICES];
  longint                       retq_due        [  MAX_SLICES];

  // Commands
  tcmd_t                        cmd_q           [           $];
  tcmd_t                        cur;
  bit                           cur_active;
  bit                           cur_live;
  bit                           cur_exit;
  bit                           cur_opened;
  bit                           cur_mem_ready;
  longint                       ready_rise_at;
  bit                           rise_reached;
  longint                       inspect_at      [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  int                           entry_rule      [  MAX_SLICES] [   NUM_SETS] [NUM_WAYS];
  line_addr_t                   either_wb       [           $];
  int                           rise_before;
  int                           rise_near;
  int                           rise_window;
  int                           rise_locked;
  longint                       cur_start;
  int                           dones;
  int                           expected_dones;
  bit                           tb_car_live;
  int                           tb_car_ways;
  line_addr_t                   tb_car_base;
  part_t                        tb_car_part;
  bit                           preset_seen     [ line_addr_t];
  int                           preset_count;
  longint                       maint_req_cycle;
  longint                       car_req_cycle;
  bit                           maint_open;
  bit                           car_open;
  int                           walk_ops;
  int                           inspects;

  // Passes of a maintenance walk
  bit                           skip_held;
  longint                       exit_seen;
  int                           passes          [  MAX_SLICES];
  longint                       pass_first      [  MAX_SLICES];
  longint                       pass_step       [  MAX_SLICES];
  longint                       pass_other      [  MAX_SLICES];
  longint                       pass_locked     [  MAX_SLICES];
  longint                       pass_last       [  MAX_SLICES];

  longint                       cycle;
  int                           errors;

  function automatic void error(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("too many errors, stopping");
      $display("FAIL seed %0d", seed);
      $finish;
    end
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic int slices();
    return 1 << slices_log2;
  endfunction

  function automatic line_addr_t window_lines(input int ways);
    return line_addr_t'(ways) * line_addr_t'(slices()) * line_addr_t'(NUM_SETS);
  endfunction

  function automatic line_addr_t line_of(input line_t l, input set_t set);
    return {l.tag, l.retained ? l.src : set};
  endfunction

  function automatic logic in_window(input line_addr_t addr);
    return addr >= tb_car_base && addr < tb_car_base + window_lines(tb_car_ways);
  endfunction

  function automatic way_mask_t lock_of(input int ways);
    return way_mask_t'((17'd1 << ways) - 1);
  endfunction

  // Exhaustive check of the window-line function against the slice hash
  task automatic check_car_lines();
    bit         seen  [line_addr_t];
    line_addr_t base;
    line_addr_t addr;
    line_addr_t span;
    int         lines;
    int         sl;
    for (sl = 0; sl <= 2; sl++) begin
      for (int ways = 1; ways <= NUM_WAYS; ways++) begin
        span = 1;
        while (span < line_addr_t'(ways) * (line_addr_t'(NUM_SETS) << sl)) span = span << 1;
        base = span * line_addr_t'(rand_range(1, 1000));
        seen.delete();
        lines = 0;
        for (int s = 0; s < (1 << sl); s++) begin
          for (int set = 0; set < NUM_SETS; set++) begin
            for (int k = 0; k < ways; k++) begin
              addr = car_line(base, way_t'(k), set_t'(set), slice_t'(s), 2'(sl));
              if (slice_hash(
                      addr, 2'(sl)
                  ) != slice_t'(s) || addr_set(
                      addr
                  ) != set_t'(set) || addr < base ||
                      addr >= base + line_addr_t'(ways) * (line_addr_t'(NUM_SETS) << sl) ||
                      ((addr - base) >> (SET_W + sl)) != line_addr_t'(k) || seen.exists(
                      addr
                  )) begin
                error($sformatf(
                      "window line: S %0d N %0d slice %0d set %0d chunk %0d gives %h",
                      1 << sl,
                      ways,
                      s,
                      set,
                      k,
                      addr
                      ));
              end
              seen[addr] = 1'b1;
              lines++;
            end
          end
        end
        if (lines != ways * (NUM_SETS << sl)) error("window line count");
      end
      $display("window lines: S %0d, N 1 to 16 checked", 1 << sl);
    end
  endtask

  // Image building
  function automatic void add_pointer(input int s, input set_t src, input set_t dest,
                                      output bit ok);
    ok = 1'b0;
    for (int k = 0; k < SCT_K; k++) begin
      if (sct[s][src][k].valid && sct[s][src][k].dest == dest) begin
        sct[s][src][k].count++;
        ok = 1'b1;
        return;
      end
    end
    for (int k = 0; k < SCT_K; k++) begin
      if (!sct[s][src][k].valid) begin
        sct[s][src][k] = '{valid: 1'b1, dest: dest, count: 1};
        ok             = 1'b1;
        return;
      end
    end
  endfunction

  function automatic int free_way(input int s, input set_t set, input int lowest);
    int start;
    start = rand_range(lowest, NUM_WAYS - 1);
    for (int i = 0; i < NUM_WAYS - lowest; i++) begin
      int w;
      w = lowest + (start - lowest + i) % (NUM_WAYS - lowest);
      if (!img[s][set][w].valid) return w;
    end
    return -1;
  endfunction

  // Place a line at home, or retained in another set of its slice
  function automatic void place(input line_addr_t addr, input bit retain, input int lowest);
    int   s;
    set_t home;
    set_t dest;
    int   w;
    bit   ok;
    s    = slice_hash(addr, 2'(slices_log2));
    home = addr_set(addr);
    if (used[s].exists(addr)) return;
    if (retain) begin
      dest = set_t'($urandom);
      if (dest == home) return;
      w = free_way(s, dest, lowest);
      if (w < 0) return;
      add_pointer(s, home, dest, ok);
      if (!ok) return;
      img[s][dest][w] = '{
          valid: 1'b1,
          retained: 1'b1,
          src: home,
          part: part_t'($urandom),
          tag: addr_tag(addr),
          dirty: 1'($urandom)
      };
    end else begin
      w = free_way(s, home, lowest);
      if (w < 0) return;
      img[s][home][w] = '{
          valid: 1'b1,
          retained: 1'b0,
          src: '0,
          part: part_t'($urandom),
          tag: addr_tag(addr),
          dirty: 1'($urandom)
      };
    end
    used[s][addr] = 1'b1;
  endfunction

  function automatic line_addr_t pool_line();
    return {POOL_TAG + tag_t'($urandom % POOL_TAGS), set_t'($urandom)};
  endfunction

  // Fill the ways above the locked ones with random lines
  function automatic void fresh_image(input int lowest);
    for (int s = 0; s < MAX_SLICES; s++) begin
      used[s].delete();
      for (int set = 0; set < NUM_SETS; set++) begin
        sct[s][set] = '0;
        for (int w = lowest; w < NUM_WAYS; w++) img[s][set][w] = '0;
        for (int w = 0; w < lowest; w++) used[s][line_of(img[s][set][w], set_t'(set))] = 1'b1;
      end
    end
    for (int i = 0; i < MAX_SLICES * NUM_SETS * NUM_WAYS * density / 100; i++) begin
      place(pool_line(), ($urandom % 8) == 0, lowest);
    end
    // Give some lines a tag error
    for (int s = 0; s < MAX_SLICES; s++) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (w >= lowest) begin
            tag_err[s][set][w] = img[s][set][w].valid && rand_range(0, 999) < tag_err_pml;
          end
        end
      end
    end
  endfunction

  // Whether a maintenance walk leaves way w alone as locked. An exit of any mode during the
  // walk opens the window ways of every set once any walk operation is accepted after the
  // walker sees them open: sets passed before it are walked again.
  function automatic bit window_locked(input int w);
    return cur_live && !cur_opened && w < tb_car_ways;
  endfunction

  // Ways a command inspects, from the image and pointers at its start
  function automatic bit walked(input int s, input int set, input int w);
    bit covered;
    if (s >= slices()) return 1'b0;
    unique case (cur.kind)
      WCMD_MAINT: begin
        if (window_locked(w)) return 1'b0;
        unique case (cur.scope)
          MSCOPE_SETWAY: return s == cur.slice && set == cur.set && w == cur.way;
          MSCOPE_RANGE: begin
            if (cur.last < cur.start) return 1'b0;
            if (cur.last - cur.start >= NUM_SETS - 1) return 1'b1;
            covered = 1'b0;
            for (line_addr_t a = cur.start; a <= cur.last; a++) begin
              if (addr_set(a) == set_t'(set)) return 1'b1;
              for (int k = 0; k < SCT_K; k++) begin
                if (start_sct[s][addr_set(a)][k].valid && start_sct[s][addr_set(a)][k].dest == set)
                  covered = 1'b1;
              end
            end
            return covered;
          end
          default:       return 1'b1;
        endcase
      end
      WCMD_CAR_ENTER: return 1'b1;
      default:        return w < tb_car_ways;
    endcase
  endfunction

  // A CAR entry writes a dirty line back when memory-ready is high as the walker decides its
  // removal, which follows the answer to the way's inspection by a few cycles. Either outcome is
  // accepted for an answer within READY_MARGIN cycles of the rise.
  function automatic int ready_rule(input longint answered);
    if (cur_mem_ready) return WB_MUST;
    if (ready_rise_at == NEVER || answered + READY_MARGIN < ready_rise_at) return WB_NEVER;
    if (answered > ready_rise_at + READY_MARGIN) return WB_MUST;
    return WB_EITHER;
  endfunction

  // Expected outcome of the command at its end, from the image at its start
  function automatic void expect_image();
    line_t      l;
    line_addr_t addr;
    bit         eligible;
    exp_wb.delete();
    either_wb.delete();
    for (int s = 0; s < MAX_SLICES; s++) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          l                  = start_img[s][set][w];
          exp_img[s][set][w] = l;
          addr               = line_of(l, set_t'(set));
          if (s >= slices() || !l.valid) continue;
          // A way with a tag error that the walk inspects is invalidated without write-back
          if (start_err[s][set][w]) begin
            if (walked(s, set, w)) exp_img[s][set][w] = '0;
            continue;
          end
          unique case (cur.kind)
            WCMD_MAINT: begin
              eligible = !window_locked(w);
              unique case (cur.scope)
                MSCOPE_RANGE:  eligible &= addr >= cur.start && addr <= cur.last;
                MSCOPE_PART:   eligible &= l.part == cur.part;
                MSCOPE_SETWAY: eligible &= s == cur.slice && set == cur.set && w == cur.way;
                default:       ;
              endcase
              if (eligible) begin
                if (cur.op != 2'd2 && l.dirty) exp_wb.push_back(addr);
                if (cur.op == 2'd1) exp_img[s][set][w].dirty = 1'b0;
                else exp_img[s][set][w] = '0;
              end
            end
            WCMD_CAR_ENTER: begin
              if (w < tb_car_ways || in_window(addr)) begin
                if (l.dirty && entry_rule[s][set][w] == WB_MUST) exp_wb.push_back(addr);
                if (l.dirty && entry_rule[s][set][w] == WB_EITHER) either_wb.push_back(addr);
                exp_img[s][set][w] = '0;
              end
            end
            default: begin
              if (w < tb_car_ways) begin
                if (cur.kind == WCMD_CAR_FLUSH && l.dirty) exp_wb.push_back(addr);
                exp_img[s][set][w] = '0;
              end
            end
          endcase
        end
      end
    end
  endfunction

  // Rebuild the pointer counts from the retained lines
  function automatic void check_sct();
    for (int s = 0; s < MAX_SLICES; s++) begin
      for (int src = 0; src < NUM_SETS; src++) begin
        for (int k = 0; k < SCT_K; k++) begin
          int n;
          if (!sct[s][src][k].valid) continue;
          n = 0;
          for (int w = 0; w < NUM_WAYS; w++) begin
            line_t l;
            l = img[s][sct[s][src][k].dest][w];
            if (l.valid && l.retained && l.src == set_t'(src)) n++;
          end
          if (n != int'(sct[s][src][k].count)) begin
            error($sformatf(
                  "slice %0d set %0d pointer %0d count %0d, %0d lines",
                  s,
                  src,
                  k,
                  sct[s][src][k].count,
                  n
                  ));
          end
        end
      end
    end
  endfunction

  // The (set, way) that every pass of the command inspects first
  function automatic set_t first_set();
    unique case (cur.scope)
      MSCOPE_RANGE:  return addr_set(cur.start);
      MSCOPE_SETWAY: return cur.set;
      default:       return '0;
    endcase
  endfunction

  function automatic way_t first_way();
    return (cur.scope == MSCOPE_SETWAY) ? cur.way : '0;
  endfunction

  // Whether the command walks anything in slice s
  function automatic bit walks_slice(input int s);
    if (cur.scope == MSCOPE_SETWAY) return s == cur.slice;
    if (cur.scope == MSCOPE_RANGE) return cur.last >= cur.start;
    return 1'b1;
  endfunction

  // Follow the passes of a maintenance walk by the holds its slots raise. A pass begins with
  // the hold of its first way, and a hold outside the first set or on its last way means the
  // walk has gone on to the next set.
  function automatic void track_pass(input int s);
    for (int h = 0; h < WALK_SLOTS; h++) begin
      if (!hold_valid[s][h]) continue;
      if (!prev_hold_valid[s][h]) begin
        if (hold_set[s][h] == first_set() && hold_way[s][h] == first_way()) begin
          if (passes[s] != 0) end_pass(s, 1'b1);
          passes[s]++;
          pass_first[s]  = cycle;
          pass_step[s]   = NEVER;
          pass_other[s]  = NEVER;
          pass_locked[s] = NEVER;
        end else if (hold_set[s][h] != first_set()) begin
          if (pass_step[s] == NEVER) pass_step[s] = cycle;
          if (pass_other[s] == NEVER) pass_other[s] = cycle;
        end else if (hold_way[s][h] == way_t'(NUM_WAYS - 1)) begin
          if (pass_step[s] == NEVER) pass_step[s] = cycle;
        end
      end
      pass_last[s] = cycle;
    end
  endfunction

  // A pass must be walked again exactly when a way that it passed over as skipped is open at
  // its end. The exit's cycle decides the case only where it lies more than a few cycles from
  // the answers and holds that show what was passed over, and the rest may go either way.
  function automatic void end_pass(input int s, input bit repeated);
    bit whole_sets;
    bit must_repeat;
    bit must_not;
    whole_sets = cur.scope inside {MSCOPE_ALL, MSCOPE_PART};
    must_repeat = exit_seen <= pass_last[s] && (pass_locked[s] + PASS_MARGIN < exit_seen ||
        (whole_sets && pass_other[s] + PASS_MARGIN < exit_seen));
    must_not = exit_seen > pass_last[s] + PASS_END_MARGIN ||
        pass_first[s] >= exit_seen + PASS_MARGIN || (cur.scope != MSCOPE_RANGE &&
        pass_step[s] >= exit_seen + PASS_MARGIN && pass_locked[s] >= exit_seen);
    if (exit_seen != NEVER) begin
      $display("[%0d] slice %0d pass %0d: holds %0d to %0d, exit seen %0d, walked again %0d",
               cycle, s, passes[s], pass_first[s], pass_last[s], exit_seen, repeated);
    end
    if (repeated && must_not) begin
      error($sformatf(
            "slice %0d: pass %0d walked again with no way passed over as skipped and then open",
            s,
            passes[s]
            ));
    end
    if (!repeated && must_repeat) begin
      error($sformatf(
            "slice %0d: pass %0d not walked again, though a way it passed over as skipped is open",
            s,
            passes[s]
            ));
    end
  endfunction

  // End-of-command checks, from the testbench's own expectation
  function automatic void finish_command();
    line_addr_t exp_sorted [$];
    line_addr_t act_sorted [$];
    int         mismatches;
    expect_image();
    mismatches = 0;
    for (int s = 0; s < MAX_SLICES; s++) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          line_t e;
          line_t a;
          e = exp_img[s][set][w];
          a = img[s][set][w];
          if (cur.kind == WCMD_CAR_ENTER && w < tb_car_ways && s < slices()) begin
            if (!a.valid || a.retained || !a.dirty || a.part != tb_car_part) begin
              if (mismatches++ < 5)
                error($sformatf("slice %0d set %0d way %0d not preset", s, set, w));
            end
          end else if (e.valid != a.valid || (e.valid && e != a)) begin
            if (mismatches++ < 5) begin
              error($sformatf("slice %0d set %0d way %0d: expected %p, holds %p", s, set, w, e, a));
            end
          end
        end
      end
    end
    if (mismatches != 0) error($sformatf("%0d ways differ from the expected image", mismatches));

    // Write-backs: every expected line once, and lines of either outcome at most once
    exp_sorted = exp_wb;
    act_sorted = act_wb;
    exp_sorted.sort();
    act_sorted.sort();
    if (either_wb.size() == 0 && exp_sorted != act_sorted) begin
      error($sformatf("write-backs: expected %0d, got %0d", exp_sorted.size(), act_sorted.size()));
    end else if (either_wb.size() != 0) begin
      int wanted  [line_addr_t];
      int optional[line_addr_t];
      int missing;
      int extra;
      foreach (exp_wb[i]) wanted[exp_wb[i]] = wanted.exists(exp_wb[i]) ? wanted[exp_wb[i]] + 1 : 1;
      foreach (either_wb[i]) begin
        optional[either_wb[i]] = optional.exists(either_wb[i]) ? optional[either_wb[i]] + 1 : 1;
      end
      extra = 0;
      foreach (act_wb[i]) begin
        if (wanted.exists(act_wb[i]) && wanted[act_wb[i]] > 0) wanted[act_wb[i]]--;
        else if (optional.exists(act_wb[i]) && optional[act_wb[i]] > 0) optional[act_wb[i]]--;
        else extra++;
      end
      missing = 0;
      foreach (wanted[a]) missing += wanted[a];
      if (missing != 0 || extra != 0) begin
        error($sformatf(
              "write-backs: expected %0d and up to %0d more, got %0d (%0d missing, %0d unexpected)",
              exp_sorted.size(),
              either_wb.size(),
              act_sorted.size(),
              missing,
              extra
              ));
      end
    end

    // A rise during the entry must leave dirty lines decided on both sides of it
    if (cur.kind == WCMD_CAR_ENTER && ready_rise_set >= 0) begin
      $display("[%0d] rise at %0d: dirty lines %0d before, %0d near, %0d window, %0d evicted after",
               cycle, ready_rise_at, rise_before, rise_near, rise_window, rise_locked);
      if (ready_rise_at == NEVER) error("memory-ready did not rise during the entry");
      if (rise_before == 0 || rise_window == 0 || rise_locked == 0) begin
        error("no dirty line decided before the rise, or no window line or eviction after it");
      end
    end

    // Presets cover the window once
    if (cur.kind == WCMD_CAR_ENTER && preset_count != int'(window_lines(tb_car_ways))) begin
      error($sformatf("presets: %0d of %0d window lines", preset_count, window_lines(tb_car_ways)));
    end

    // Every write before the start and every write-back of the walk has its B
    for (int id = 0; id < entry_created.size(); id++) begin
      if ((entry_created[id] < cur_start || entry_walker[id]) && !entry_b[id]) begin
        error($sformatf("write %0d (created %0d) has no B at done", id, entry_created[id]));
      end
    end

    // A range smaller than the cache walks only its sets and their destinations
    if (cur.kind == WCMD_MAINT && cur.scope == MSCOPE_RANGE && cur.last - cur.start < NUM_SETS - 1)
    begin
      for (int s = 0; s < slices(); s++) begin
        bit allowed[NUM_SETS];
        for (int set = 0; set < NUM_SETS; set++) allowed[set] = 1'b0;
        for (line_addr_t a = cur.start; a <= cur.last; a++) begin
          allowed[addr_set(a)] = 1'b1;
          for (int k = 0; k < SCT_K; k++) begin
            if (start_sct[s][addr_set(a)][k].valid) allowed[start_sct[s][addr_set(a)][k].dest] = 1;
          end
        end
        for (int set = 0; set < NUM_SETS; set++) begin
          if (inspected[s][set] && !allowed[set]) begin
            error($sformatf("range walk on slice %0d inspected set %0d", s, set));
          end
        end
      end
    end

    // A maintenance walk repeats at most once, after an exit
    if (cur.kind == WCMD_MAINT) begin
      for (int s = 0; s < slices(); s++) begin
        if (passes[s] != 0) end_pass(s, 1'b0);
        if (passes[s] > 2) error($sformatf("slice %0d walked %0d passes", s, passes[s]));
        if (passes[s] == 0 && walks_slice(s)) error($sformatf("slice %0d walked no pass", s));
      end
    end

    check_sct();
    $display(
        "[%0d] command %s scope %0d op %0d done: %0d operations, %0d inspects, %0d write-backs",
        cycle, cur.kind.name(), cur.scope, cur.op, walk_ops, inspects, act_sorted.size());
  endfunction

  // Is this action on (slice, set, way) allowed by the command
  function automatic void check_action(input int s, input walk_op_t op);
    line_t      l;
    line_addr_t addr;
    bit         ok;
    l    = img[s][op.set][op.way];
    addr = line_of(l, op.set);
    if (op.kind == WOP_PRESET) begin
      ok = cur.kind == WCMD_CAR_ENTER && op.way < tb_car_ways && in_window(op.addr) &&
          slice_hash(op.addr, 2'(slices_log2)) == slice_t'(s) && addr_set(op.addr) == op.set &&
          ((op.addr - tb_car_base) >> (SET_W + slices_log2)) == line_addr_t'(op.way) &&
          op.part == tb_car_part && !preset_seen.exists(op.addr) && !l.valid;
      if (!ok) error($sformatf("slice %0d: bad preset %p", s, op));
      if (copies_of(s, op.addr) != 0) begin
        error($sformatf("slice %0d: preset of %h while a copy of it is still valid", s, op.addr));
      end
      return;
    end
    if (tag_err[s][op.set][op.way]) begin
      if (op.kind != WOP_INVAL || op.writeback) begin
        error($sformatf(
              "slice %0d: %s with write-back %0d of set %0d way %0d, which has a tag error",
              s,
              op.kind.name(),
              op.writeback,
              op.set,
              op.way
              ));
      end
      return;
    end
    if (!l.valid || op.addr != addr) begin
      error($sformatf(
            "slice %0d: %s of set %0d way %0d, which holds %p", s, op.kind.name(), op.set, op.way, l
            ));
      return;
    end
    if (op.kind == WOP_INVAL && (op.entry.retained != l.retained ||
        (l.retained && op.entry.src_set != l.src))) begin
      error($sformatf("slice %0d: invalidation carries entry %p for %p", s, op.entry, l));
    end
    unique case (cur.kind)
      WCMD_MAINT: begin
        ok = !skip_seen[op.way];
        unique case (cur.scope)
          MSCOPE_RANGE:  ok &= addr >= cur.start && addr <= cur.last;
          MSCOPE_PART:   ok &= l.part == cur.part;
          MSCOPE_SETWAY: ok &= s == cur.slice && op.set == cur.set && op.way == cur.way;
          default:       ;
        endcase
        if (cur.op == 2'd1) ok &= op.kind == WOP_CLEAN && l.dirty;
        else ok &= op.kind == WOP_INVAL && op.writeback == (cur.op == 2'd3);
      end
      WCMD_CAR_ENTER: begin
        int rule;
        rule = ready_rule(inspect_at[s][op.set][op.way]);
        entry_rule[s][op.set][op.way] = rule;
        ok = op.kind == WOP_INVAL && (op.way < tb_car_ways || in_window(addr));
        if (rule != WB_EITHER && op.writeback != (rule == WB_MUST)) begin
          error($sformatf(
                "slice %0d: %h removed with write-back %0d, inspected at %0d, the rise at %0d",
                s,
                addr,
                op.writeback,
                inspect_at[s][op.set][op.way],
                ready_rise_at
                ));
        end
        if (l.dirty && ready_rise_set >= 0) begin
          if (rule == WB_NEVER) rise_before++;
          else if (rule == WB_EITHER) rise_near++;
          else if (in_window(addr)) rise_window++;
          else rise_locked++;
        end
      end
      default: begin
        ok = op.kind == WOP_INVAL && op.way < tb_car_ways &&
            op.writeback == (cur.kind == WCMD_CAR_FLUSH);
      end
    endcase
    if (!ok) error($sformatf("slice %0d: %s of %p outside the command", s, op.kind.name(), l));
  endfunction

  // Valid copies of a line in its home set and in the destinations of the home set's pointers
  function automatic int copies_of(input int s, input line_addr_t addr);
    int   n;
    set_t home;
    home = addr_set(addr);
    n    = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (img[s][home][w].valid && !img[s][home][w].retained && line_of(
              img[s][home][w], home
          ) == addr)
        n++;
    end
    for (int k = 0; k < SCT_K; k++) begin
      if (!sct[s][home][k].valid) continue;
      for (int w = 0; w < NUM_WAYS; w++) begin
        line_t l;
        l = img[s][sct[s][home][k].dest][w];
        if (l.valid && l.retained && l.src == home && l.tag == addr_tag(addr)) n++;
      end
    end
    return n;
  endfunction

  // Debug views of the poisoned-line slots
  function automatic int room_of(input int s);
    unique case (s)
      0:       return int'(g_slice[0].u_walker.u_poison.room_r);
      1:       return int'(g_slice[1].u_walker.u_poison.room_r);
      2:       return int'(g_slice[2].u_walker.u_poison.room_r);
      default: return int'(g_slice[3].u_walker.u_poison.room_r);
    endcase
  endfunction

  function automatic string slots_of(input int s);
    unique case (s)
      0:       return $sformatf("%p", g_slice[0].u_walker.u_poison.state_r);
      1:       return $sformatf("%p", g_slice[1].u_walker.u_poison.state_r);
      2:       return $sformatf("%p", g_slice[2].u_walker.u_poison.state_r);
      default: return $sformatf("%p", g_slice[3].u_walker.u_poison.state_r);
    endcase
  endfunction

  // Install an unrelated clean line over a way, as an MSHR would
  function automatic void replace_line(input int s, input set_t set, input way_t way);
    line_t l;
    l = img[s][set][way];
    if (l.valid && l.retained) begin
      for (int k = 0; k < SCT_K; k++) begin
        if (sct[s][l.src][k].valid && sct[s][l.src][k].dest == set) begin
          sct[s][l.src][k].count--;
          if (sct[s][l.src][k].count == 0) sct[s][l.src][k].valid = 1'b0;
        end
      end
    end
    img[s][set][way] = '{
        valid: 1'b1,
        retained: 1'b0,
        src: '0,
        part: part_t'($urandom),
        tag: tag_t'(POOL_TAG + POOL_TAGS + way),
        dirty: 1'b0
    };
    psn_prior[s][set][way] = img[s][set][way];
    psn_expect[s][set][way] = 1'b0;
    tag_err[s][set][way] = 1'b0;
  endfunction

  // A poisoned-line invalidation removes a reported line that is clean, without write-back
  function automatic void check_poison(input int s, input walk_op_t op);
    line_t l;
    l = img[s][op.set][op.way];
    if (tag_err[s][op.set][op.way]) begin
      if (op.kind != WOP_INVAL || op.writeback || !psn_reported[s].exists(op.addr)) begin
        error($sformatf(
              "slice %0d: poison %s of set %0d way %0d with a tag error",
              s,
              op.kind.name(),
              op.set,
              op.way
              ));
      end
      psn_invals++;
      return;
    end
    if (op.kind != WOP_INVAL || op.writeback || !l.valid || l.dirty || op.addr != line_of(
            l, op.set
        ) || !psn_reported[s].exists(
            op.addr
        ) || op.entry.retained != l.retained || (l.retained && op.entry.src_set != l.src)) begin
      error($sformatf(
            "slice %0d: poison %s of set %0d way %0d, which holds %p",
            s,
            op.kind.name(),
            op.set,
            op.way,
            l
            ));
    end
    psn_invals++;
  endfunction

  function automatic void push_writeback(input int s, input line_addr_t addr, input bit removed);
    act_wb.push_back(addr);
    entry_created.push_back(cycle);
    entry_walker.push_back(1'b1);
    entry_b.push_back(1'b0);
    wbb_pend[s].push_back('{id: entry_created.size() - 1, due: cycle + rand_range(1, 8),
                          addr: addr});
    if (!removed) return;
    if (wb_unseen[s].exists(addr)) wb_unseen[s][addr]++;
    else wb_unseen[s][addr] = 1;
  endfunction

  // Answer one operation from the image
  function automatic walk_res_t answer(input int s, input walk_op_t op);
    walk_res_t r;
    line_t     l;
    int        roll;
    r      = '0;
    r.hold = op.hold;
    l      = img[s][op.set][op.way];
    roll   = rand_range(0, 99);
    if (op.kind == WOP_INSPECT) begin
      inspects++;
      inspected[s][op.set] = 1'b1;
      if (roll < busy_pct) begin
        // For a poisoned line, a busy way is one reserved for an install, which replaces the
        // line: put an unrelated line there
        if (op.hold >= WALK_HOLD_W'(WALK_SLOTS)) replace_line(s, op.set, op.way);
        r.kind = WRES_BUSY;
        return r;
      end
      // For a poisoned line, a retry stands for an MSHR of the line still in flight
      if (op.hold >= WALK_HOLD_W'(WALK_SLOTS) && roll < busy_pct + retry_pct) begin
        r.kind = WRES_RETRY;
        return r;
      end
      r.kind  = tag_err[s][op.set][op.way] ? WRES_ERROR : WRES_DONE;
      r.entry = '{valid: l.valid, retained: l.retained, src_set: l.src, part: l.part};
      r.tag   = l.tag;
      r.dirty = l.dirty;
      r.sct   = sct[s][op.set];
      if (op.hold < WALK_HOLD_W'(WALK_SLOTS)) inspect_at[s][op.set][op.way] = cycle;
      // Note the pass's first answer for a window way
      if (op.hold < WALK_HOLD_W'(WALK_SLOTS) && cur.kind == WCMD_MAINT &&
          op.way < tb_car_ways && pass_locked[s] == NEVER) begin
        pass_locked[s] = cycle;
      end
      return r;
    end
    if (roll < retry_pct) begin
      r.kind = WRES_RETRY;
      return r;
    end
    if (roll < retry_pct + busy_pct) begin
      r.kind = WRES_BUSY;
      return r;
    end
    // No write-back buffer credit
    if (l.valid && l.dirty && (op.kind == WOP_CLEAN || (op.kind == WOP_INVAL && op.writeback)) &&
        wbb_q[s].size() + wbb_pend[s].size() >= NUM_WBB) begin
      r.kind = WRES_RETRY;
      return r;
    end
    r.kind = WRES_DONE;
    walk_ops++;
    if (op.hold >= WALK_HOLD_W'(WALK_SLOTS)) check_poison(s, op);
    else check_action(s, op);
    unique case (op.kind)
      WOP_CLEAN: begin
        if (l.valid && l.dirty) begin
          r.readout = 1'b1;
          push_writeback(s, line_of(l, op.set), 1'b0);
          img[s][op.set][op.way].dirty = 1'b0;
        end
      end
      WOP_INVAL: begin
        if (l.valid && op.writeback && l.dirty) begin
          r.readout = 1'b1;
          push_writeback(s, line_of(l, op.set), 1'b1);
        end
        if (l.valid && l.retained) begin
          for (int k = 0; k < SCT_K; k++) begin
            if (sct[s][l.src][k].valid && sct[s][l.src][k].dest == op.set) begin
              sct[s][l.src][k].count--;
              if (sct[s][l.src][k].count == 0) sct[s][l.src][k].valid = 1'b0;
            end
          end
        end
        img[s][op.set][op.way]     = '0;
        tag_err[s][op.set][op.way] = 1'b0;
      end
      WOP_PRESET: begin
        preset_seen[op.addr] = 1'b1;
        preset_count++;
        tag_err[s][op.set][op.way] = 1'b0;
        img[s][op.set][op.way] = '{
            valid: 1'b1,
            retained: 1'b0,
            src: '0,
            part: op.part,
            tag: addr_tag(op.addr),
            dirty: 1'b1
        };
      end
      default: error("unknown operation");
    endcase
    return r;
  endfunction

  // Report a read that found a poisoned word: mostly a valid line, some dirty, some empty
  // ways and some stale addresses
  function automatic void report_poison(input int s);
    set_t       set;
    way_t       way;
    line_t      l;
    line_addr_t addr;
    set = set_t'($urandom);
    way = way_t'($urandom);
    for (int i = 0; i < 20 && rand_range(0, 99) < 80; i++) begin
      if (img[s][set][way].valid) break;
      set = set_t'($urandom);
      way = way_t'($urandom);
    end
    l    = img[s][set][way];
    addr = (rand_range(0, 99) < 15) ? pool_line() : line_of(l, set);
    if ((l.valid && !l.dirty && addr == line_of(l, set)) || tag_err[s][set][way]) begin
      psn_expect[s][set][way] = 1'b1;
    end
    psn_reported[s][addr] = 1'b1;
    psn_valid[s] <= 1'b1;
    psn[s]       <= '{set: set, way: way, addr: addr};
    psn_reports++;
  endfunction

  // Stand-in slices, drains and the memory port
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Restart the stand-ins empty; writes lost in the reset count as answered
      cmd_q.delete();
      cur_active  = 1'b0;
      maint_open  = 1'b0;
      car_open    = 1'b0;
      tb_car_live = 1'b0;
      for (int s = 0; s < MAX_SLICES; s++) begin
        pend[s].delete();
        wbb_q[s].delete();
        wbb_pend[s].delete();
        wb_unseen[s].delete();
        last_due[s]   = 0;
        retq_due[s]   = 0;
        start_busy[s] = '0;
        for (int h = 0; h < WALK_HOLDS; h++) begin
          outstanding[s][h] = 0;
        end
      end
      for (int id = 0; id < entry_b.size(); id++) entry_b[id] = 1'b1;
      for (int t = 0; t < MEM_WR_SLOTS; t++) table_used[t] = 1'b0;
      table_insert.delete();
      wop_ready  <= '0;
      wres_valid <= '0;
      mshr_busy  <= '0;
      mshr_free  <= '0;
      retq_empty <= '1;
      wbb_count  <= '0;
      wbb_free   <= '0;
      wr_busy    <= '0;
      wr_free    <= '0;
    end else begin
      // Commands start
      if (walk_start != '0) begin
        if (cmd_q.size() == 0) begin
          error("walk started with no command requested");
        end else begin
          cur           = cmd_q.pop_front();
          cur_active    = 1'b1;
          cur_live      = tb_car_live;
          cur_exit      = 1'b0;
          cur_opened    = 1'b0;
          cur_mem_ready = mem_ready;
          cur_start     = cycle;
          ready_rise_at = NEVER;
          rise_reached  = 1'b0;
          rise_before   = 0;
          rise_near     = 0;
          rise_window   = 0;
          rise_locked   = 0;
          skip_held     = 1'b0;
          exit_seen     = NEVER;
          start_img     = img;
          start_err     = tag_err;
          start_sct     = sct;
          act_wb.delete();
          walk_ops = 0;
          inspects = 0;
          for (int s = 0; s < MAX_SLICES; s++) begin
            for (int set = 0; set < NUM_SETS; set++) inspected[s][set] = 1'b0;
            passes[s]      = 0;
            pass_first[s]  = NEVER;
            pass_step[s]   = NEVER;
            pass_other[s]  = NEVER;
            pass_locked[s] = NEVER;
            pass_last[s]   = 0;
          end
          if (cur.kind == WCMD_CAR_ENTER) begin
            preset_seen.delete();
            preset_count = 0;
            for (int s = 0; s < MAX_SLICES; s++) begin
              for (int set = 0; set < NUM_SETS; set++) begin
                for (int w = 0; w < NUM_WAYS; w++) begin
                  entry_rule[s][set][w] = cur_mem_ready ? WB_MUST : WB_NEVER;
                  inspect_at[s][set][w] = 0;
                end
              end
            end
          end
          if (walk_start != 4'((1 << slices()) - 1)) error("walkers of the enabled slices only");
        end
        for (int s = 0; s < MAX_SLICES; s++) begin
          start_busy[s] = mshr_busy[s] & ~mshr_free[s];
          retq_due[s]   = cycle + rand_range(0, 60);
        end
      end

      // Note the cycle in which the walkers see CAR end during a maintenance command
      if (cur_active && cur.kind == WCMD_MAINT) begin
        if (skip_seen != '0) skip_held = 1'b1;
        else if (skip_held && exit_seen == NEVER) exit_seen = cycle;
      end

      // Note when slice 0's entry walk first holds a way of the set where memory-ready rises
      if (cur_active && cur.kind == WCMD_CAR_ENTER && ready_rise_set >= 0) begin
        for (int h = 0; h < WALK_SLOTS; h++) begin
          if (hold_valid[0][h] && int'(hold_set[0][h]) >= ready_rise_set) rise_reached = 1'b1;
        end
      end

      for (int s = 0; s < MAX_SLICES; s++) begin
        // Operations offered
        if (wop_valid[s] && wop_ready[s]) begin
          walk_op_t op;
          int       h;
          longint   due;
          op = wop[s];
          h  = op.hold;
          if (s >= slices() || (h < WALK_SLOTS && !cur_active))
            error($sformatf("slice %0d: operation outside a walk", s));
          if (h < WALK_SLOTS && (start_busy[s] != '0 || cycle <= retq_due[s])) begin
            error($sformatf("slice %0d: operation before the start drain", s));
          end
          if (!prev_hold_valid[s][h] || prev_hold_set[s][h] != op.set ||
              prev_hold_way[s][h] != op.way || !hold_valid[s][h]) begin
            error($sformatf(
                  "slice %0d: %s of set %0d way %0d without an earlier hold",
                  s,
                  op.kind.name(),
                  op.set,
                  op.way
                  ));
          end
          if (op.kind != WOP_INSPECT && (!prev_addr_valid[s][h] || prev_addr[s][h] != op.addr ||
              !hold_addr_valid[s][h])) begin
            error($sformatf("slice %0d: %s without the line's address held", s, op.kind.name()));
          end
          if (outstanding[s][h] != 0) begin
            error($sformatf("slice %0d: hold %0d has too many operations", s, h));
          end
          if (h < WALK_SLOTS && !status.noretain) error("walk operation without noretain");
          if (h < WALK_SLOTS && (cur.kind != WCMD_MAINT || (cur_live && !cur_exit))) begin
            if (status.lock_mask != lock_of(tb_car_ways)) error("lock mask during the walk");
          end
          if (cur.kind != WCMD_MAINT && status.car_live) error("CAR live during a CAR walk");
          if (cur.kind == WCMD_MAINT && !cur_exit && status.car_live != cur_live) begin
            error("CAR live changed");
          end
          if (h < WALK_SLOTS && cur.kind == WCMD_MAINT && skip_seen == '0) cur_opened = 1'b1;
          outstanding[s][h]++;
          due = cycle + rand_range(1, max_latency);
          if (due > last_due[s]) last_due[s] = due;
          pend[s].push_back('{op: op, due: last_due[s]});
        end

        // Results, in issue order
        wres_valid[s] <= 1'b0;
        if (pend[s].size() != 0 && pend[s][0].due <= cycle) begin
          pend_op_t p;
          p = pend[s].pop_front();
          if (!hold_valid[s][p.op.hold]) error($sformatf("slice %0d: hold dropped early", s));
          outstanding[s][p.op.hold]--;
          wres_valid[s] <= 1'b1;
          wres[s]       <= answer(s, p.op);
        end
        wop_ready[s]  <= rand_range(0, 99) < ready_pct;

        // Reads: released at P3 or done with their data, a poisoned line reported with some
        rd_grant[s]   <= 1'b0;
        rd_release[s] <= 1'b0;
        rd_done[s]    <= 1'b0;
        psn_valid[s]  <= 1'b0;
        for (int i = 0; i < rd_q[s].size(); i++) begin
          if (rd_q[s][i].due == cycle && rd_q[s][i].at_p3) begin
            rd_release[s] <= 1'b1;
            rd_q[s].delete(i);
            break;
          end
        end
        for (int i = 0; i < rd_q[s].size(); i++) begin
          if (rd_q[s][i].due == cycle && !rd_q[s][i].at_p3) begin
            rd_done[s] <= 1'b1;
            if (rand_range(0, 99) < 40) report_poison(s);
            rd_q[s].delete(i);
            break;
          end
        end
        // The slice shows a grant a cycle late: one shown now was made in the last cycle under
        // the hold of that cycle, and reads are at least two cycles apart. Its release follows
        // 3 cycles later and its data 8.
        if (psn_grants && s < slices() && cycle >= next_grant[s]) begin
          if (rd_hold[s]) begin
            rd_holds++;
          end else if (rand_range(0, 99) < 70) begin
            bit rel;
            rel = rand_range(0, 99) < 30;
            rd_grant[s] <= 1'b1;
            rd_q[s].push_back('{at_p3: rel, due: cycle + (rel ? 3 : 8)});
            next_grant[s] = cycle + 2;
          end
        end

        // A line read out by an invalidation stays held until it is in the write-back buffer
        for (int h = 0; h < WALK_HOLDS; h++) begin
          bit still;
          still = 1'b0;
          for (int g = 0; g < WALK_HOLDS; g++) begin
            still |= hold_addr_valid[s][g] && hold_addr[s][g] == prev_addr[s][h];
          end
          if (prev_addr_valid[s][h] && !still && wb_unseen[s].exists(prev_addr[s][h])) begin
            error($sformatf(
                  "slice %0d: hold of %h dropped before its write-back entered the buffer",
                  s,
                  prev_addr[s][h]
                  ));
          end
        end

        if (cur_active && cur.kind == WCMD_MAINT && s < slices()) track_pass(s);

        // Save the holds for the next cycle's checks
        prev_hold_valid[s] = hold_valid[s];
        prev_addr_valid[s] = hold_addr_valid[s];
        for (int h = 0; h < WALK_HOLDS; h++) begin
          prev_hold_set[s][h] = hold_set[s][h];
          prev_hold_way[s][h] = hold_way[s][h];
          prev_addr[s][h]     = hold_addr[s][h];
        end

        // Write-back buffer: one line enters a cycle, and the walker is told its address
        wb_push_valid[s] <= 1'b0;
        if (wbb_pend[s].size() != 0 && wbb_pend[s][0].due <= cycle) begin
          wbb_push_t p;
          p = wbb_pend[s].pop_front();
          wbb_q[s].push_back(p.id);
          wb_push_valid[s] <= 1'b1;
          wb_push_addr[s]  <= p.addr;
          if (wb_unseen[s].exists(p.addr)) begin
            wb_unseen[s][p.addr]--;
            if (wb_unseen[s][p.addr] == 0) wb_unseen[s].delete(p.addr);
          end
        end
        wbb_count[s] <= (WBB_W + 1)'(wbb_q[s].size());
        wbb_free[s]  <= 1'b0;
        if (wbb_q[s].size() != 0 && rand_range(0, 99) < 30 && table_insert.size() == 0) begin
          int free_slots;
          free_slots = 0;
          for (int t = 0; t < MEM_WR_SLOTS; t++) if (!table_used[t]) free_slots++;
          if (free_slots > 1) begin
            wbb_free[s] <= 1'b1;
            table_insert.push_back(wbb_q[s].pop_front());
          end
        end

        // MSHRs and the retention queue
        for (int m = 0; m < NUM_MSHR; m++) begin
          mshr_free[s][m] <= 1'b0;
          if (mshr_busy[s][m] && mshr_free[s][m]) begin
            mshr_busy[s][m] <= 1'b0;
            start_busy[s][m] = 1'b0;
          end else if (mshr_busy[s][m] && mshr_due[s][m] <= cycle) begin
            mshr_free[s][m] <= 1'b1;
          end else if (!mshr_busy[s][m] && rand_range(0, 9999) < 5) begin
            mshr_busy[s][m] <= 1'b1;
            mshr_due[s][m] = cycle + rand_range(2, 300);
          end
        end
        retq_empty[s] <= cycle >= retq_due[s];

        // MSHRs in use before a command
        if (seed_request && s < slices()) begin
          for (int i = 0; i < 4; i++) begin
            int m;
            m = rand_range(0, NUM_MSHR - 1);
            if (!mshr_busy[s][m]) begin
              mshr_busy[s][m] <= 1'b1;
              mshr_due[s][m] = cycle + rand_range(20, 500);
            end
          end
        end
      end
      seed_request = 1'b0;

      // Write table of the memory port. A write-back buffer entry is freed, as by its credit,
      // in the cycle its line enters the table.
      for (int t = 0; t < MEM_WR_SLOTS; t++) begin
        wr_free[t] <= 1'b0;
        if (table_used[t] && wr_free[t]) begin
          table_used[t] = 1'b0;
          wr_busy[t] <= 1'b0;
        end else if (table_used[t] && table_due[t] <= cycle && !wr_free[t]) begin
          wr_free[t] <= 1'b1;
          entry_b[table_id[t]] = 1'b1;
        end
      end
      if (table_insert.size() != 0) begin
        for (int t = 0; t < MEM_WR_SLOTS; t++) begin
          if (!table_used[t]) begin
            table_used[t] = 1'b1;
            table_id[t]   = table_insert.pop_front();
            table_due[t]  = cycle + rand_range(5, 150);
            wr_busy[t] <= 1'b1;
            break;
          end
        end
      end

      // Status
      if (walk_busy != '0 && !status.noretain) error("walker busy without noretain");
      if (!status.done) begin
        if (maint_open && cycle > maint_req_cycle + 2 && !status.maint_busy)
          error("MAINT_BUSY low");
        if (car_open && cycle > car_req_cycle + 2 && !status.car_busy) error("CAR_BUSY low");
      end
      if (!maint_open && cycle > maint_req_cycle + 2 && status.maint_busy) error("MAINT_BUSY high");
      if (!car_open && cycle > car_req_cycle + 2 && status.car_busy) error("CAR_BUSY high");
      if (tb_car_live && cycle > car_req_cycle + 2) begin
        if (!status.car_live || status.lock_mask != lock_of(tb_car_ways)) error("CAR not live");
      end
      if (status.done) begin
        dones++;
        if (!cur_active) begin
          error("done without a command");
        end else begin
          if (walk_busy != '0) error("done while a walker is busy");
          if (hold_valid != '0) error("done with a hold up");
          for (int s = 0; s < MAX_SLICES; s++) if (pend[s].size() != 0) error("done too early");
          finish_command();
          if (cur.kind == WCMD_MAINT) begin
            maint_open = 1'b0;
            if (status.maint_busy) error("MAINT_BUSY at done");
          end else begin
            car_open = 1'b0;
            if (status.car_busy) error("CAR_BUSY at done");
          end
          if (cur.kind == WCMD_CAR_ENTER) begin
            tb_car_live = 1'b1;
            if (!status.car_live || status.lock_mask != lock_of(tb_car_ways)) begin
              error("CAR not live at the end of entry");
            end
          end
          if (cur.kind == WCMD_CAR_FLUSH || cur.kind == WCMD_CAR_DISCARD) begin
            if (status.car_live || status.lock_mask != '0) error("CAR still locked after exit");
          end
          cur_active = 1'b0;
        end
      end
    end
  end

  // Request helpers, as the register file gives them
  task automatic pulse(input maint_req_t r);
    @(posedge clk);
    req <= r;
    @(posedge clk);
    req <= '0;
  endtask

  function automatic walk_cmd_t base_cmd();
    walk_cmd_t c;
    c             = '0;
    c.car_ways    = (WAY_W + 1)'(car_ways);
    c.car_base    = tb_car_base;
    c.car_part    = tb_car_part;
    c.slices_log2 = 2'(slices_log2);
    return c;
  endfunction

  task automatic wait_dones(input int target);
    longint limit;
    limit = cycle + CMD_LIMIT;
    while (dones < target && cycle < limit) @(posedge clk);
    if (dones < target) begin
      error("command did not finish");
      $display("FAIL seed %0d", seed);
      $finish;
    end
  endtask

  // Seed write-backs and MSHRs in flight before a command
  task automatic busy_before();
    for (int s = 0; s < slices(); s++) begin
      for (int i = 0; i < 3; i++) begin
        entry_created.push_back(cycle);
        entry_walker.push_back(1'b0);
        entry_b.push_back(1'b0);
        wbb_pend[s].push_back('{id: entry_created.size() - 1, due: cycle, addr: '1});
      end
    end
    seed_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  function automatic tcmd_t random_maint();
    tcmd_t       c;
    line_addr_t  span;
    int unsigned pick;
    c       = '0;
    c.kind  = WCMD_MAINT;
    c.op    = 2'(rand_range(1, 3));
    c.scope = maint_scope_e'(rand_range(0, 3));
    c.part  = part_t'($urandom);
    c.set   = set_t'($urandom);
    c.way   = way_t'($urandom);
    c.slice = slice_t'(rand_range(0, slices() - 1));
    c.start = pool_line();
    pick    = rand_range(0, 3);
    unique case (pick)
      0:       span = rand_range(0, 40);
      1:       span = rand_range(100, 511);
      2:       span = rand_range(512, 4000);
      default: span = rand_range(0, 1000);
    endcase
    c.last = c.start + span;
    if (c.scope == MSCOPE_SETWAY) begin
      // Aim at a valid line most of the time
      for (int i = 0; i < 20; i++) begin
        if (img[c.slice][c.set][c.way].valid && !(tb_car_live && c.way < tb_car_ways)) break;
        c.set = set_t'($urandom);
        c.way = way_t'($urandom);
      end
    end
    return c;
  endfunction

  // Give a maintenance command with write-backs and MSHRs in flight before it
  task automatic request_maint(input tcmd_t c, output int target);
    maint_req_t r;
    $display(
        "[%0d] maintenance op %0d scope %0d start %h last %h part %0d set %0d way %0d slice %0d",
        cycle, c.op, c.scope, c.start, c.last, c.part, c.set, c.way, c.slice);
    busy_before();
    r             = '0;
    r.maint_start = 1'b1;
    r.cmd         = base_cmd();
    r.cmd.op      = c.op;
    r.cmd.scope   = c.scope;
    r.cmd.start   = c.start;
    r.cmd.last    = c.last;
    r.cmd.part    = c.part;
    r.cmd.set     = c.set;
    r.cmd.way     = c.way;
    r.cmd.slice   = c.slice;
    cmd_q.push_back(c);
    target          = dones + 1;
    maint_open      = 1'b1;
    maint_req_cycle = cycle + 1;
    pulse(r);
  endtask

  task automatic run_maint(input tcmd_t c, input bit reset_mid = 1'b0);
    int target;
    request_maint(c, target);
    if (reset_mid) begin
      repeat (rand_range(20, 3000)) @(posedge clk);
      reset_walk();
      return;
    end
    wait_dones(target);
  endtask

  // Reset in the middle of a walk: the controller and walkers must come back idle with every
  // status bit clear, and the stand-ins restart empty.
  task automatic reset_walk();
    $display("[%0d] reset during the walk", cycle);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (status != '0 || walk_busy != '0 || hold_valid != '0 || wop_valid != '0) begin
      error("controller or walkers not idle after reset");
    end
  endtask

  task automatic car_enter(input bit with_maint);
    maint_req_t r;
    tcmd_t      c;
    tcmd_t      m;
    int         target;
    $display("[%0d] CAR entry: %0d ways, %0d slices, base %h, memory ready %0d", cycle, car_ways,
             slices(), tb_car_base, (ready_rise_set >= 0) ? 0 : mem_ready_at_entry);
    fresh_image(0);
    // Put some window lines in the cache beforehand, at home and retained
    for (int i = 0; i < 200; i++) begin
      place(tb_car_base + line_addr_t'(rand_range(0, window_lines(car_ways) - 1)),
            ($urandom % 3) == 0, 0);
    end
    mem_ready <= (ready_rise_set >= 0) ? 1'b0 : 1'(mem_ready_at_entry);
    busy_before();
    tb_car_ways = car_ways;
    c           = '0;
    c.kind      = WCMD_CAR_ENTER;
    cmd_q.push_back(c);
    r             = '0;
    r.car_enter   = 1'b1;
    r.cmd         = base_cmd();
    target        = dones + 1;
    car_open      = 1'b1;
    car_req_cycle = cycle + 1;
    pulse(r);
    if (with_maint) begin
      // A command given during entry waits for it and skips the locked ways
      m       = random_maint();
      m.scope = MSCOPE_ALL;
      cmd_q.push_back(m);
      r               = '0;
      r.maint_start   = 1'b1;
      r.cmd           = base_cmd();
      r.cmd.op        = m.op;
      r.cmd.scope     = m.scope;
      maint_open      = 1'b1;
      maint_req_cycle = cycle + 1;
      pulse(r);
      target++;
    end

    // Raise memory-ready part-way through the entry's first pass
    if (ready_rise_set >= 0) begin
      while (!rise_reached && dones < target) @(posedge clk);
      mem_ready <= 1'b1;
      ready_rise_at = cycle;
      $display("[%0d] memory-ready rises, slice 0 at set %0d", cycle, ready_rise_set);
    end
    wait_dones(target);
    mem_ready <= 1'b1;
  endtask

  task automatic car_exit(input car_exit_e mode);
    maint_req_t r;
    tcmd_t      c;
    int         target;
    $display("[%0d] CAR exit, mode %s", cycle, mode.name());
    busy_before();
    r           = '0;
    r.car_exit  = 1'b1;
    r.exit_mode = mode;
    r.cmd       = base_cmd();
    tb_car_live = 1'b0;
    if (mode == CAR_EXIT_KEEP) begin
      target = dones;
      pulse(r);
      repeat (2) @(posedge clk);
      if (status.car_live || status.lock_mask != '0) error("keep exit left CAR locked");
      repeat (100) @(posedge clk);
      if (dones != target) error("done after a keep exit");
      return;
    end
    c      = '0;
    c.kind = (mode == CAR_EXIT_FLUSH) ? WCMD_CAR_FLUSH : WCMD_CAR_DISCARD;
    cmd_q.push_back(c);
    target        = dones + 1;
    car_open      = 1'b1;
    car_req_cycle = cycle + 1;
    pulse(r);
    wait_dones(target);
  endtask

  function automatic bit walk_held();
    for (int s = 0; s < slices(); s++) begin
      if (hold_valid[s][WALK_SLOTS-1:0] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A random maintenance command whose scope takes in window lines: the whole cache, the CAR
  // partition, a range inside the window or a window way (scope 0 to 3), or a random one of them
  function automatic tcmd_t window_maint(input int scope);
    tcmd_t       c;
    line_addr_t  first;
    line_addr_t  span;
    int unsigned pick;
    c     = random_maint();
    span  = window_lines(tb_car_ways);
    first = line_addr_t'(rand_range(0, 32'(span / 2)));
    pick  = (scope >= 0) ? scope : rand_range(0, 3);
    unique case (maint_scope_e'(pick))
      MSCOPE_ALL: c.scope = MSCOPE_ALL;
      MSCOPE_PART: begin
        c.scope = MSCOPE_PART;
        c.part  = tb_car_part;
      end
      MSCOPE_RANGE: begin
        c.scope = MSCOPE_RANGE;
        c.start = tb_car_base + first;
        c.last  = tb_car_base + first + line_addr_t'(rand_range(0, 32'(span - 1 - first)));
      end
      default: begin
        c.scope = MSCOPE_SETWAY;
        c.way   = way_t'(rand_range(0, tb_car_ways - 1));
      end
    endcase
    return c;
  endfunction

  // A maintenance command with a CAR exit given at a random point of it. The command must walk
  // the window ways of every set once the walker sees them open, and never while skipped. A
  // flush or discard exit runs its own walk after the command.
  task automatic run_maint_exit(input tcmd_t c, input car_exit_e mode);
    maint_req_t r;
    tcmd_t      e;
    int         target;
    int         delay;
    request_maint(c, target);
    if (exit_first != 0) begin
      // Give the exit once a walk holds its first way, so that it lands in the first set
      while (!walk_held() && dones < target) @(posedge clk);
    end else begin
      delay = ($urandom % 4 == 0) ? rand_range(0, 20) : rand_range(20, 4000);
      while (delay > 0 && dones < target) begin
        @(posedge clk);
        delay--;
      end
    end
    $display("[%0d] CAR exit during the command, mode %s", cycle, mode.name());
    r           = '0;
    r.car_exit  = 1'b1;
    r.exit_mode = mode;
    r.cmd       = base_cmd();
    tb_car_live = 1'b0;
    if (dones < target) cur_exit = 1'b1;
    if (mode != CAR_EXIT_KEEP) begin
      e      = '0;
      e.kind = (mode == CAR_EXIT_FLUSH) ? WCMD_CAR_FLUSH : WCMD_CAR_DISCARD;
      cmd_q.push_back(e);
      car_open      = 1'b1;
      car_req_cycle = cycle + 1;
    end
    pulse(r);
    wait_dones(target);
    $display("[%0d] window ways walked as open: %0d", cycle, cur_opened);

    // Wait for the exit's own walk
    if (mode != CAR_EXIT_KEEP) begin
      wait_dones(target + 1);
      $display("[%0d] exit walk done", cycle);
    end
    repeat (4) @(posedge clk);
    if (status.car_live || status.lock_mask != '0) error("exit left CAR locked");
  endtask

  // Reads with poisoned lines on a fresh image: every clean reported line is invalidated,
  // and nothing else changes
  task automatic run_poison();
    longint limit;
    int     quiet;
    int     mismatches;
    fresh_image(0);
    psn_prior = img;
    for (int s = 0; s < MAX_SLICES; s++) begin
      psn_reported[s].delete();
      next_grant[s] = 0;
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int w = 0; w < NUM_WAYS; w++) psn_expect[s][set][w] = 1'b0;
      end
    end
    psn_reports = 0;
    psn_invals  = 0;
    rd_holds    = 0;
    $display("[%0d] poisoned-line reads", cycle);
    psn_grants = 1'b1;
    repeat (3000) @(posedge clk);
    psn_grants = 1'b0;
    // Wait until the reads, the reports on their way and the slots are all done
    limit      = cycle + CMD_LIMIT;
    quiet      = 0;
    while (cycle < limit && quiet < 4) begin
      bit busy;
      busy = psn_idle != '1 || psn_valid != '0;
      for (int s = 0; s < MAX_SLICES; s++) busy |= rd_q[s].size() != 0 || pend[s].size() != 0;
      quiet = busy ? 0 : quiet + 1;
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (psn_idle != '1) begin
      error("poisoned-line slots still busy");
      for (int s = 0; s < MAX_SLICES; s++) begin
        $display("slice %0d: room %0d, slots %p", s, room_of(s), slots_of(s));
      end
    end
    mismatches = 0;
    for (int s = 0; s < MAX_SLICES; s++) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          line_t e;
          e = psn_expect[s][set][w] ? '0 : psn_prior[s][set][w];
          if (e != img[s][set][w] && mismatches++ < 5) begin
            error($sformatf(
                  "slice %0d set %0d way %0d: expected %p, holds %p", s, set, w, e, img[s][set][w]
                  ));
          end
        end
      end
    end
    check_sct();
    $display("[%0d] poisoned-line reads done: %0d reports, %0d invalidations, %0d held cycles",
             cycle, psn_reports, psn_invals, rd_holds);
  endtask

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slices_log2=%d", slices_log2)) slices_log2 = 2;
    if (!$value$plusargs("car_ways=%d", car_ways)) car_ways = 2;
    if (!$value$plusargs("exit=%d", exit_mode)) exit_mode = 1;
    if (!$value$plusargs("maint=%d", num_maint)) num_maint = 6;
    if (!$value$plusargs("busy_pct=%d", busy_pct)) busy_pct = 5;
    if (!$value$plusargs("retry_pct=%d", retry_pct)) retry_pct = 5;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("max_latency=%d", max_latency)) max_latency = 8;
    if (!$value$plusargs("mem_ready=%d", mem_ready_at_entry)) mem_ready_at_entry = 1;
    if (!$value$plusargs("ready_rise=%d", ready_rise_set)) ready_rise_set = -1;
    if (!$value$plusargs("overlap=%d", overlap)) overlap = 0;
    if (!$value$plusargs("density=%d", density)) density = 25;
    if (!$value$plusargs("reset_walk=%d", reset_walk_at)) reset_walk_at = 0;
    if (!$value$plusargs("tag_err=%d", tag_err_pml)) tag_err_pml = 20;
    if (!$value$plusargs("exit_during=%d", exit_during)) exit_during = 0;
    if (!$value$plusargs("exit_scope=%d", exit_scope)) exit_scope = -1;
    if (!$value$plusargs("exit_first=%d", exit_first)) exit_first = 0;
    void'($urandom(seed));
    $display("walker testbench: seed %0d, %0d slices, %0d CAR ways, exit %0d, %0d commands", seed,
             1 << slices_log2, car_ways, exit_mode, num_maint);

    cycle           = 0;
    errors          = 0;
    dones           = 0;
    cur_active      = 1'b0;
    tb_car_live     = 1'b0;
    tb_car_ways     = 0;
    tb_car_part     = part_t'($urandom);
    tb_car_base     = WINDOW_AREA + line_addr_t'(rand_range(0, 63)) * 34'h8000;
    maint_open      = 1'b0;
    car_open        = 1'b0;
    maint_req_cycle = 0;
    car_req_cycle   = 0;
    ready_rise_at   = NEVER;
    rise_reached    = 1'b0;
    for (int s = 0; s < MAX_SLICES; s++) last_due[s] = 0;
    for (int t = 0; t < MEM_WR_SLOTS; t++) table_used[t] = 1'b0;
    seed_request  = 1'b0;
    req           = '0;
    mem_ready     = 1'b1;
    wop_ready     = '0;
    wres_valid    = '0;
    wres          = '0;
    mshr_busy     = '0;
    mshr_free     = '0;
    retq_empty    = '1;
    wbb_count     = '0;
    wbb_free      = '0;
    wr_busy       = '0;
    wr_free       = '0;
    rd_grant      = '0;
    wb_push_valid = '0;
    wb_push_addr  = '0;
    rd_release    = '0;
    rd_done       = '0;
    psn_valid     = '0;
    psn           = '0;
    psn_grants    = 1'b0;
    rst_n         = 1'b0;

    check_car_lines();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Maintenance on a cache without CAR
    for (int i = 0; i < num_maint; i++) begin
      fresh_image(0);
      run_maint(random_maint(), reset_walk_at == i + 1);
    end

    // CAR entry, maintenance while live, exit, and maintenance after it
    car_enter(overlap != 0);
    for (int i = 0; i < 2; i++) begin
      fresh_image(car_ways);
      run_maint(random_maint());
    end
    if (exit_during != 0) begin
      fresh_image(car_ways);
      run_maint_exit(window_maint(exit_scope), car_exit_e'(exit_mode));
    end else begin
      car_exit(car_exit_e'(exit_mode));
    end
    fresh_image(0);
    run_maint(random_maint());

    run_poison();

    repeat (20) @(posedge clk);
    if (errors == 0) $display("PASS seed %0d", seed);
    else $display("FAIL seed %0d", seed);
    $finish;
  end

endmodule
