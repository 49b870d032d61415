// Slice testbench

module pt_slice_tb;
  import pt_pkg::*;
  import pt_slice_pkg::SLICE_TAG_W;
  import pt_slice_pkg::META_CHECK_W;
  import pt_slice_pkg::META_POS;
  import pt_slice_pkg::TAG_RECORD_W;
  import pt_slice_pkg::tag_record_t;
  import pt_slice_pkg::meta_check;
  import pt_slice_pkg::tag_encode;

  // The testbench keeps its own state in one clock process, updated in order, and starts every
  // counter at its declared value.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned INIT_TIMEOUT = 4000;
  localparam longint unsigned STALL_LIMIT = 20000;
  localparam longint unsigned DRAIN_LIMIT = 50000;
  localparam int unsigned READ_SLOTS = NUM_PORTS * ROB_LINES;
  localparam int unsigned WRITE_SLOTS = NUM_PORTS * WTRK_DEPTH;

  // Settings (plusargs)
  int unsigned seed;
  int unsigned num_requests;
  int unsigned num_sets_used;
  int unsigned num_tags_used;
  int unsigned max_outstanding;
  int unsigned read_pct;
  int unsigned na_pct;
  int unsigned full_pct;
  int unsigned ready_pct;
  int unsigned mem_ready_pct;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned mask_change_pct;
  int unsigned narrow_masks;
  int unsigned cache_enable;
  int unsigned reset_at;
  int unsigned same_line_pct;
  int unsigned gap_max;
  int unsigned toggle_pct;
  int unsigned retention;
  int unsigned tag_inj;
  string       directed = "";
  int unsigned hold_walk;
  int unsigned credit_delay;
  int unsigned walk_pct;
  int unsigned slice_id;
  int unsigned latency_case;
  int unsigned not_ready_pct;

  logic        clk;
  logic        rst_n = 1'b0;
  // Known from time zero, so checks of the decision logic see no unknown setting
  cfg_t        cfg = '0;

  logic        req_valid;
  line_req_t   req;
  logic        req_credit;
  logic        rd_valid;
  rd_resp_t    rd;
  logic        rd_credit;
  logic        wack_valid;
  wr_ack_t     wack;
  logic        wack_credit;
  logic        mrd_valid;
  mem_rd_t     mrd;
  logic        mrd_credit;
  logic        fill_valid;
  mem_fill_t   fill;
  logic        wb_valid;
  wb_entry_t   wb;
  logic        wb_credit;
  logic        walk_start = 1'b0;
  walk_cmd_t   walk_cmd = '0;
  logic        walk_busy;
  logic        walk_done;
  logic        init_done;
  logic        idle;
  logic        empty;
  inj_t        inj = '0;
  logic        inj_done;

  // Error reports, and the walker's side of the pipeline, which the directed tests drive in
  // place of the walker by forcing the slice's internal connections
  logic      [SLICE_ERR_SRC-1:0] err_valid;
  err_rep_t  [SLICE_ERR_SRC-1:0] err;
  logic                          wop_valid = 1'b0;
  logic                          wop_ready;
  walk_op_t                      wop = '0;
  logic                          wres_valid;
  walk_res_t                     wres;
  logic                          wb_push_valid;
  line_addr_t                    wb_push_addr;
  logic       [WALK_HOLDS-1:0]   hold_valid = '0;
  set_t       [WALK_HOLDS-1:0]   hold_set = '0;
  way_t       [WALK_HOLDS-1:0]   hold_way = '0;
  logic       [WALK_HOLDS-1:0]   hold_addr_valid = '0;
  line_addr_t [WALK_HOLDS-1:0]   hold_addr = '0;
  logic                          read_hold = 1'b0;

  pt_slice dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_slice_id   (slice_t'(slice_id)),
    .i_cfg        (cfg),
    .i_mem_ready  (1'b1),
    .i_req_valid  (req_valid),
    .i_req        (req),
    .o_req_credit (req_credit),
    .o_rd_valid   (rd_valid),
    .o_rd         (rd),
    .i_rd_credit  (rd_credit),
    .o_wack_valid (wack_valid),
    .o_wack       (wack),
    .i_wack_credit(wack_credit),
    .o_mrd_valid  (mrd_valid),
    .o_mrd        (mrd),
    .i_mrd_credit (mrd_credit),
    .i_fill_valid (fill_valid),
    .i_fill       (fill),
    .o_wb_valid   (wb_valid),
    .o_wb         (wb),
    .i_wb_credit  (wb_credit),
    .i_walk_start (walk_start),
    .i_walk_cmd   (walk_cmd),
    .o_walk_busy  (walk_busy),
    .o_walk_done  (walk_done),
    .i_inj        (inj),
    .o_inj_done   (inj_done),
    .o_err_valid  (err_valid),
    .o_err        (err),
    .o_corrected  (),
    .o_evt        (),
    .o_init_done  (init_done),
    .o_idle       (idle),
    .o_empty      (empty)
  );

  // The slice registers its reset once more, and that stage holds no value before the first
  // edge, so assertions start once it has sampled the reset
  initial begin
    $assertoff;
    repeat (RESET_STAGES) @(posedge clk);
    $asserton;
  end

  // The walker's results and write-back pushes are watched inside the slice
  assign wop_ready     = dut.wop_ready;
  assign wres_valid    = dut.wres_valid;
  assign wres          = dut.wres;
  assign wb_push_valid = dut.wb_push_valid;
  assign wb_push_addr  = dut.wb_push_addr;

  // The directed walker cases replace the walker's operations, holds and read hold at the
  // pipeline's inputs with the testbench's own from the start; in every other run the walker
  // drives them
  initial begin
    string dir_name;
    int unsigned hold_case;
    if (!$value$plusargs("directed=%s", dir_name)) dir_name = "";
    if (!$value$plusargs("hold_walk=%d", hold_case)) hold_case = 0;
    if (dir_name == "wr10_walk_hold" || hold_case != 0) begin
      force dut.u_core.i_wop_valid = wop_valid;
      force dut.u_core.i_wop = wop;
      force dut.u_core.i_hold_valid = hold_valid;
      force dut.u_core.i_hold_set = hold_set;
      force dut.u_core.i_hold_way = hold_way;
      force dut.u_core.i_hold_addr_valid = hold_addr_valid;
      force dut.u_core.i_hold_addr = hold_addr;
      force dut.u_core.i_read_hold = read_hold;
      force dut.u_walker.i_wop_ready = 1'b0;
      force dut.u_walker.i_wres_valid = 1'b0;
    end
  end

  // Channel side: the request crossbar's credit count, and the receivers' buffers (crossbar
  // read and ack buffers, the memory port's read queue and write queue). A receiver frees one
  // entry a cycle at random and returns its credit from a flop. The write queue applies a
  // write-back to DRAM only when it returns the credit, as the memory port's write table
  // orders a line there, so a read that passes a write-back still waiting for its credit finds
  // the old line.
  int unsigned     req_credits = REQ_CREDITS;
  int unsigned     rd_held = 0;
  int unsigned     wack_held = 0;
  int unsigned     mrd_held = 0;
  wb_entry_t       wb_held[$];

  // Credits on their way back, each with the cycle it is returned in
  longint unsigned rd_due[$];
  longint unsigned wack_due[$];
  longint unsigned mrd_due[$];
  longint unsigned wb_due[$];

  // Memory image, and the line as the slice must hold it after every accepted write
  line_data_t dram      [line_addr_t];
  line_data_t model_line[line_addr_t];
  line_addr_t lines     [          $];

  // Outstanding reads: expected line, later writes that may show through, halves seen. A
  // request marked not_ready may fail, and a failed read answers every half with errors.
  typedef struct {
    logic            busy;
    line_addr_t      addr;
    line_data_t      expect_data;
    logic [1:0]      halves;
    longint unsigned issued;
    logic            not_ready;
    logic            failed;
  } read_rec_t;

  typedef struct {
    line_addr_t  addr;
    line_mask_t  mask;
    line_data_t  data;
    int unsigned reader;
  } overlap_t;

  // Outstanding writes. A write marked not_ready is performed only if its ack carries no error,
  // so the model takes its bytes then, under the bytes of every write accepted after it.
  typedef struct {
    logic            busy;
    line_addr_t      addr;
    longint unsigned issued;
    logic            not_ready;
    line_mask_t      mask;
    line_data_t      data;
    line_mask_t      later;
  } write_rec_t;

  read_rec_t  reads   [ READ_SLOTS];
  write_rec_t writes  [WRITE_SLOTS];
  overlap_t   overlaps[          $];

  // Lines of the directed tests, and memory latencies they set per line
  line_addr_t  dir_a;
  line_addr_t  dir_b;
  int unsigned line_latency[line_addr_t];

  // Memory reads in flight, one per MSHR, and the fill beats still to send
  typedef struct {
    mshr_idx_t       idx;
    logic            beat;
    half_data_t      data;
    longint unsigned due;
  } beat_t;

  logic            [NUM_MSHR-1:0] mrd_busy = '0;
  line_addr_t                     mrd_line          [   NUM_MSHR];
  int unsigned                    reads_of_line     [line_addr_t];
  logic            [         1:0] mrd_beats_left    [   NUM_MSHR];
  beat_t                          beats             [          $];

  // Progress
  longint unsigned                cycle = 0;
  longint unsigned                last_progress = 0;
  int unsigned                    errors = 0;
  int unsigned                    issued_reads = 0;
  int unsigned                    issued_writes = 0;
  int unsigned                    done_reads = 0;
  int unsigned                    done_writes = 0;
  int unsigned                    mem_reads = 0;
  int unsigned                    mem_writes = 0;
  int unsigned                    outstanding = 0;
  int unsigned                    mask_changes = 0;
  int unsigned                    not_ready_reads_failed = 0;
  int unsigned                    not_ready_reads_served = 0;
  int unsigned                    not_ready_writes_failed = 0;
  int unsigned                    not_ready_writes_done = 0;

  // Fail with a message, stopping after MAX_ERRORS
  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("too many errors, stopping");
      $fatal(1, "slice testbench failed");
    end
  endfunction

  // Deterministic initial contents of a line that was never written
  function automatic line_data_t initial_line(input line_addr_t addr);
    line_data_t value;
    for (int w = 0; w < LINE_W / 64; w++) begin
      value[w*64+:64] = {addr[31:0], 8'hA5, 8'(w), 16'(addr[LINE_ADDR_W-1:32])} ^ 64'h5DEE_CE66_D1CE_4E5B;
    end
    return value;
  endfunction

  function automatic line_data_t dram_line(input line_addr_t addr);
    if (!dram.exists(addr)) dram[addr] = initial_line(addr);
    return dram[addr];
  endfunction

  function automatic line_data_t model_value(input line_addr_t addr);
    if (!model_line.exists(addr)) model_line[addr] = dram_line(addr);
    return model_line[addr];
  endfunction

  function automatic line_data_t merge_bytes(input line_data_t base, input line_data_t data,
                                             input line_mask_t mask);
    line_data_t value;
    value = base;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (mask[b]) value[b*8+:8] = data[b*8+:8];
    end
    return value;
  endfunction

  function automatic logic [31:0] rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // Request generation

  line_addr_t last_line;

  // Reuse the last line often, so that requests to one line arrive cycles apart
  function automatic line_addr_t pick_line();
    if (lines.size() == 0 || $urandom % 100 >= same_line_pct)
      last_line = lines[$urandom%lines.size()];
    return last_line;
  endfunction

  function automatic line_mask_t pick_mask();
    line_mask_t  mask;
    int unsigned style;
    if ($urandom % 100 < full_pct) return '1;
    style = $urandom % 3;
    if (style == 0) begin
      mask                      = '0;
      mask[($urandom%4)*16+:16] = '1;
    end else if (style == 1) begin
      mask = {$urandom, $urandom};
    end else begin
      mask                      = '0;
      mask[$urandom%LINE_BYTES] = 1'b1;
    end
    if (mask == '0) mask[0] = 1'b1;
    return mask;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int find_free_read();
    int start;
    start = int'($urandom % READ_SLOTS);
    for (int i = 0; i < READ_SLOTS; i++) begin
      int slot_index;
      slot_index = (start + i) % READ_SLOTS;
      if (!reads[slot_index].busy) return slot_index;
    end
    return -1;
  endfunction

  function automatic int find_free_write();
    int start;
    start = int'($urandom % WRITE_SLOTS);
    for (int i = 0; i < WRITE_SLOTS; i++) begin
      int slot_index;
      slot_index = (start + i) % WRITE_SLOTS;
      if (!writes[slot_index].busy) return slot_index;
    end
    return -1;
  endfunction

  localparam int unsigned WALK_BUSY_LAG = 3;

  typedef enum logic [1:0] {
    MWALK_CLEAN_ALL,
    MWALK_FLUSH_ALL,
    MWALK_SETWAY_OWN,
    MWALK_SETWAY_OTHER
  } mwalk_e;

  mwalk_e          mwalk_kind = MWALK_CLEAN_ALL;
  logic            mwalk_running = 1'b0;
  longint unsigned mwalk_started = 0;
  bit              mwalk_touched[line_addr_t];
  int unsigned     mwalk_ops = 0;
  int unsigned     mwalk_way_ops = 0;
  set_t            mwalk_set = '0;
  way_t            mwalk_way = '0;
  int unsigned     walks_done = 0;

  // While a walk of every line runs, only reads are sent, so the walk's check at done covers
  // every line that had no write in flight at its start
  function automatic logic walk_reads_only();
    return mwalk_running && mwalk_kind inside {MWALK_CLEAN_ALL, MWALK_FLUSH_ALL};
  endfunction

  // Build the next request; returns 0 when no slot or tracker entry is free
  function automatic logic make_request(output line_req_t next);
    int slot_index;
    next      = '0;
    next.addr = pick_line();
    next.part = part_t'($urandom % NUM_PARTS);
    if ($urandom % 100 < read_pct || walk_reads_only()) begin
      slot_index = find_free_read();
      if (slot_index < 0) return 1'b0;
      next.kind  = REQ_READ;
      next.port  = port_t'(slot_index / ROB_LINES);
      next.tag   = ROB_W'(slot_index % ROB_LINES);
      next.wmask = '1;
    end else begin
      slot_index = find_free_write();
      if (slot_index < 0) return 1'b0;
      next.kind  = ($urandom % 100 < na_pct) ? REQ_WRITE_NA : REQ_WRITE;
      next.port  = port_t'(slot_index / WTRK_DEPTH);
      next.tag   = ROB_W'(slot_index % WTRK_DEPTH);
      next.wmask = pick_mask();
      next.wdata = random_line();
    end
    if (not_ready_pct != 0 && $urandom % 100 < not_ready_pct) next.not_ready = 1'b1;
    return 1'b1;
  endfunction

  // Record an accepted request in the model
  function automatic void accept_request(input line_req_t accepted);
    int         slot_index;
    line_data_t value;
    value = model_value(accepted.addr);
    if (accepted.kind == REQ_READ) begin
      slot_index = int'(accepted.port) * ROB_LINES + int'(accepted.tag);
      if (reads[slot_index].busy) fail($sformatf("read slot %0d reused while busy", slot_index));
      reads[slot_index].busy        = 1'b1;
      reads[slot_index].addr        = accepted.addr;
      reads[slot_index].expect_data = value;
      reads[slot_index].halves      = '0;
      reads[slot_index].issued      = cycle;
      reads[slot_index].not_ready   = accepted.not_ready;
      reads[slot_index].failed      = 1'b0;
      issued_reads++;

      // A not_ready write still waiting for its ack may have been performed before this read
      for (int w = 0; w < WRITE_SLOTS; w++) begin
        if (writes[w].busy && writes[w].not_ready && writes[w].addr == accepted.addr) begin
          overlaps.push_back('{accepted.addr, writes[w].mask & ~writes[w].later, writes[w].data,
                             slot_index});
        end
      end
    end else begin
      slot_index = int'(accepted.port) * WTRK_DEPTH + int'(accepted.tag[WTRK_W-1:0]);
      if (writes[slot_index].busy) fail($sformatf("write entry %0d reused while busy", slot_index));

      // Cover the bytes of the not_ready writes that are still waiting for their acks. A later
      // not_ready write covers nothing yet, because its own ack comes after theirs and applies it.
      for (int w = 0; w < WRITE_SLOTS; w++) begin
        if (!accepted.not_ready && writes[w].busy && writes[w].not_ready &&
            writes[w].addr == accepted.addr) begin
          writes[w].later |= accepted.wmask;
        end
      end

      writes[slot_index].busy      = 1'b1;
      writes[slot_index].addr      = accepted.addr;
      writes[slot_index].issued    = cycle;
      writes[slot_index].not_ready = accepted.not_ready;
      writes[slot_index].mask      = accepted.wmask;
      writes[slot_index].data      = accepted.wdata;
      writes[slot_index].later     = '0;
      if (!accepted.not_ready) begin
        model_line[accepted.addr] = merge_bytes(value, accepted.wdata, accepted.wmask);
      end
      issued_writes++;
      if (mwalk_running) mwalk_touched[accepted.addr] = 1'b1;

      // A write accepted while a read of its line waits may show through in that read
      for (int r = 0; r < READ_SLOTS; r++) begin
        if (reads[r].busy && reads[r].addr == accepted.addr) begin
          overlaps.push_back('{accepted.addr, accepted.wmask, accepted.wdata, r});
        end
      end
    end
    outstanding++;
  endfunction

  // Check one half of a read against the model
  function automatic void check_read(input rd_resp_t resp);
    int         slot_index;
    line_data_t expect_data;
    half_data_t got;
    slot_index = int'(resp.port) * ROB_LINES + int'(resp.slot);
    if (int'(resp.port) >= NUM_PORTS || !reads[slot_index].busy) begin
      fail($sformatf(
           "read data for port %0d slot %0d that has no read outstanding", resp.port, resp.slot));
      return;
    end
    if (reads[slot_index].halves[resp.half]) begin
      fail($sformatf(
           "half %0d of read port %0d slot %0d answered twice", resp.half, resp.port, resp.slot));
      return;
    end
    // A not_ready read fails whole: every beat in error and zero data
    if (reads[slot_index].not_ready && reads[slot_index].halves != '0 &&
        (resp.err != '0) != reads[slot_index].failed) begin
      fail($sformatf(
           "not_ready read port %0d slot %0d line %h failed in one half only",
           resp.port,
           resp.slot,
           reads[slot_index].addr
           ));
    end
    if (reads[slot_index].not_ready && resp.err != '0) begin
      if (resp.err != '1 || resp.data != '0) begin
        fail($sformatf(
             "not_ready read port %0d slot %0d line %h failed with errors %b, data %h",
             resp.port,
             resp.slot,
             reads[slot_index].addr,
             resp.err,
             resp.data
             ));
      end
      reads[slot_index].failed = 1'b1;
    end else if (resp.err != '0) begin
      fail($sformatf(
           "read port %0d slot %0d line %h returned an error",
           resp.port,
           resp.slot,
           reads[slot_index].addr
           ));
    end
    expect_data = reads[slot_index].expect_data;
    got         = resp.data;
    for (int b = 0; b < LINE_BYTES / 2 && !reads[slot_index].failed; b++) begin
      int unsigned line_byte;
      logic        ok;
      line_byte = resp.half * (LINE_BYTES / 2) + b;
      ok        = got[b*8+:8] == expect_data[line_byte*8+:8];
      foreach (overlaps[o]) begin
        if (overlaps[o].reader == slot_index && overlaps[o].mask[line_byte]
            && got[b*8+:8] == overlaps[o].data[line_byte*8+:8]) begin
          ok = 1'b1;
        end
      end
      if (!ok) begin
        fail($sformatf(
             "read port %0d slot %0d line %h byte %0d: got %h, expected %h",
             resp.port,
             resp.slot,
             reads[slot_index].addr,
             line_byte,
             got[b*8+:8],
             expect_data[line_byte*8+:8]
             ));
        break;
      end
    end
    reads[slot_index].halves[resp.half] = 1'b1;
    if (reads[slot_index].halves == 2'b11) begin
      reads[slot_index].busy = 1'b0;
      for (int o = overlaps.size() - 1; o >= 0; o--) begin
        if (overlaps[o].reader == slot_index) overlaps.delete(o);
      end
      done_reads++;
      outstanding--;
      last_progress = cycle;
      if (reads[slot_index].not_ready && reads[slot_index].failed) not_ready_reads_failed++;
      else if (reads[slot_index].not_ready) not_ready_reads_served++;
    end
  endfunction

  function automatic void check_wack(input wr_ack_t ack);
    int         slot_index;
    write_rec_t write;
    slot_index = int'(ack.port) * WTRK_DEPTH + int'(ack.idx);
    if (int'(ack.port) >= NUM_PORTS || !writes[slot_index].busy) begin
      fail($sformatf(
           "write ack for port %0d entry %0d that has no write outstanding", ack.port, ack.idx));
      return;
    end
    if (ack.err && !writes[slot_index].not_ready) begin
      fail($sformatf("write port %0d entry %0d returned an error", ack.port, ack.idx));
    end

    // Take a performed not_ready write under the bytes of the writes accepted after it
    write = writes[slot_index];
    if (write.not_ready && ack.err) begin
      not_ready_writes_failed++;
    end else if (write.not_ready) begin
      model_line[write.addr] =
          merge_bytes(model_value(write.addr), write.data, write.mask & ~write.later);
      not_ready_writes_done++;
    end
    writes[slot_index].busy = 1'b0;
    done_writes++;
    outstanding--;
    last_progress = cycle;
  endfunction

  // Memory side: capture the line when the read is accepted, return beats later in any order
  function automatic void accept_mem_read(input mem_rd_t request);
    line_data_t      value;
    longint unsigned due;
    if (mrd_busy[request.idx])
      fail($sformatf("memory read ID %0d reused while in flight", request.idx));
    // With parallel probes an MSHR served by a probe still waits for its read and discards
    // the fill, so a later miss of the line may read it again
    if (retention != 2 && reads_of_line.exists(request.addr) && reads_of_line[request.addr] != 0) begin
      fail($sformatf("second memory read of line %h while one is in flight", request.addr));
    end
    foreach (wb_held[i]) begin
      if (wb_held[i].addr == request.addr) begin
        fail($sformatf("memory read of line %h while its write-back waits for its credit",
                       request.addr));
      end
    end
    if (!reads_of_line.exists(request.addr)) reads_of_line[request.addr] = 0;
    reads_of_line[request.addr]++;
    mrd_busy[request.idx]       = 1'b1;
    mrd_line[request.idx]       = request.addr;
    mrd_beats_left[request.idx] = 2'd2;
    value                       = dram_line(request.addr);
    due                         = cycle + longint'(rand_range(min_latency, max_latency));
    if (line_latency.exists(request.addr)) due = cycle + longint'(line_latency[request.addr]);
    beats.push_back('{request.idx, 1'b0, value[HALF_W-1:0], due});
    beats.push_back('{request.idx, 1'b1, value[LINE_W-1:HALF_W], due + longint'(rand_range(0, 4))});
    mem_reads++;
  endfunction

  function automatic void accept_write_back(input wb_entry_t entry);
    if (entry.mask == '0) fail($sformatf("write-back of line %h with no byte enabled", entry.addr));
    if (entry.poison != '0) fail($sformatf("write-back of line %h carries poison", entry.addr));
    wb_held.push_back(entry);
    mem_writes++;
  endfunction

  // A write-back reaches DRAM when its credit returns
  function automatic void retire_write_back();
    wb_entry_t entry;
    entry = wb_held.pop_front();
    dram[entry.addr] = merge_bytes(dram_line(entry.addr), entry.data, entry.mask);
  endfunction

  // Forget the channel side after a reset: every credit home, every buffer empty
  function automatic void reset_channels();
    req_credits = REQ_CREDITS;
    rd_held     = 0;
    wack_held   = 0;
    mrd_held    = 0;
    wb_held.delete();
    rd_due.delete();
    wack_due.delete();
    mrd_due.delete();
    wb_due.delete();
  endfunction

  // Return the credit that is due in this cycle, if any
  function automatic logic credit_due(inout longint unsigned due[$]);
    if (due.size() != 0 && due[0] <= cycle) begin
      void'(due.pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pick a due fill beat, oldest of a random pair; beat 1 never goes before beat 0
  function automatic int pick_beat();
    int candidates[$];
    foreach (beats[i]) begin
      if (beats[i].due <= cycle) begin
        logic blocked;
        blocked = 1'b0;
        if (beats[i].beat) begin
          foreach (beats[j]) begin
            if (beats[j].idx == beats[i].idx && !beats[j].beat) blocked = 1'b1;
          end
        end
        if (!blocked) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic way_mask_t random_mask();
    way_mask_t mask;
    if (narrow_masks == 2 || (narrow_masks != 0 && $urandom % 2 == 0)) begin
      mask                    = '0;
      mask[$urandom%NUM_WAYS] = 1'b1;
      if (narrow_masks == 1 && $urandom % 2 == 0) mask[$urandom%NUM_WAYS] = 1'b1;
    end else begin
      mask = way_mask_t'($urandom);
    end
    if (mask == '0) mask = '1;
    return mask;
  endfunction


  // Backdoor audit of the slice after the final drain: one valid copy per line, the state
  // RAM's valid bits and partitions agree with the tags, every retained line is counted by a
  // live pointer of its source whose count equals its retained lines, and the occupancy
  // count agrees with the valid bits. An entry that still holds a tag error is counted by
  // its state bits and retention record, which the error leaves intact.
  localparam int unsigned TAG_WORD_W = SLICE_TAG_W + TAG_RECORD_W;

  function automatic logic [TAG_WORD_W-1:0] audit_word(input int way, input set_t set_idx);
    unique case (way)
      0: return dut.u_core.u_lookup.u_tag_array.g_way[0].u_ram.g_flops.mem_r[set_idx];
      1: return dut.u_core.u_lookup.u_tag_array.g_way[1].u_ram.g_flops.mem_r[set_idx];
      2: return dut.u_core.u_lookup.u_tag_array.g_way[2].u_ram.g_flops.mem_r[set_idx];
      3: return dut.u_core.u_lookup.u_tag_array.g_way[3].u_ram.g_flops.mem_r[set_idx];
      4: return dut.u_core.u_lookup.u_tag_array.g_way[4].u_ram.g_flops.mem_r[set_idx];
      5: return dut.u_core.u_lookup.u_tag_array.g_way[5].u_ram.g_flops.mem_r[set_idx];
      6: return dut.u_core.u_lookup.u_tag_array.g_way[6].u_ram.g_flops.mem_r[set_idx];
      7: return dut.u_core.u_lookup.u_tag_array.g_way[7].u_ram.g_flops.mem_r[set_idx];
      8: return dut.u_core.u_lookup.u_tag_array.g_way[8].u_ram.g_flops.mem_r[set_idx];
      9: return dut.u_core.u_lookup.u_tag_array.g_way[9].u_ram.g_flops.mem_r[set_idx];
      10: return dut.u_core.u_lookup.u_tag_array.g_way[10].u_ram.g_flops.mem_r[set_idx];
      11: return dut.u_core.u_lookup.u_tag_array.g_way[11].u_ram.g_flops.mem_r[set_idx];
      12: return dut.u_core.u_lookup.u_tag_array.g_way[12].u_ram.g_flops.mem_r[set_idx];
      13: return dut.u_core.u_lookup.u_tag_array.g_way[13].u_ram.g_flops.mem_r[set_idx];
      14: return dut.u_core.u_lookup.u_tag_array.g_way[14].u_ram.g_flops.mem_r[set_idx];
      15: return dut.u_core.u_lookup.u_tag_array.g_way[15].u_ram.g_flops.mem_r[set_idx];
      default: return '0;
    endcase
  endfunction

  function automatic pt_slice_pkg::slice_tag_t audit_entry(input int way, input set_t set_idx);
    logic [TAG_WORD_W-1:0] word;
    word = audit_word(way, set_idx);
    return pt_slice_pkg::slice_tag_t'(word[SLICE_TAG_W-1:0]);
  endfunction

  function automatic tag_record_t audit_record(input int way, input set_t set_idx);
    logic [TAG_WORD_W-1:0] word;
    word = audit_word(way, set_idx);
    return tag_record_t'(word[TAG_WORD_W-1:SLICE_TAG_W]);
  endfunction

  // Correct the meta fields of an entry; true when the entry holds a tag error, which is an
  // uncorrectable meta code or a tag parity error of a valid entry
  function automatic logic tag_error(input pt_slice_pkg::slice_tag_t entry,
                                     output tag_meta_t meta);
    logic [  TAG_META_W-1:0] bits;
    logic [META_CHECK_W-1:0] syndrome;
    logic                    overall;
    logic                    fixed;
    bits     = entry.meta;
    syndrome = meta_check(entry.meta) ^ entry.meta_ecc[META_CHECK_W-1:0];
    overall  = ^{entry.meta, entry.meta_ecc};
    fixed    = 1'b0;
    for (int i = 0; i < TAG_META_W; i++) begin
      if (syndrome == META_POS[i]) begin
        bits[i] = !bits[i];
        fixed   = 1'b1;
      end
    end
    meta = overall && fixed ? tag_meta_t'(bits) : entry.meta;
    if (overall && !fixed && $countones(syndrome) > 1) return 1'b1;
    if (!overall && syndrome != '0) return 1'b1;
    return meta.valid && (^{entry.tag, entry.tag_parity});
  endfunction

  function automatic pt_slice_pkg::slice_state_t audit_state(input set_t set_idx);
    unique case (set_idx[8:7])
      0: return pt_slice_pkg::slice_state_t'(dut.u_core.u_lookup.u_state_array.g_segment[0].u_ram.g_flops.mem_r[set_idx[6:0]]);
      1: return pt_slice_pkg::slice_state_t'(dut.u_core.u_lookup.u_state_array.g_segment[1].u_ram.g_flops.mem_r[set_idx[6:0]]);
      2: return pt_slice_pkg::slice_state_t'(dut.u_core.u_lookup.u_state_array.g_segment[2].u_ram.g_flops.mem_r[set_idx[6:0]]);
      3: return pt_slice_pkg::slice_state_t'(dut.u_core.u_lookup.u_state_array.g_segment[3].u_ram.g_flops.mem_r[set_idx[6:0]]);
      default: return '0;
    endcase
  endfunction

  int unsigned retained_lines = 0;
  int unsigned pointers_seen = 0;

  function automatic void audit_slice();
    int unsigned copies[line_addr_t];
    int unsigned ret_count[int unsigned];
    int unsigned valid_lines;
    int unsigned errors_left;
    valid_lines    = 0;
    errors_left    = 0;
    retained_lines = 0;
    pointers_seen  = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      pt_slice_pkg::slice_state_t state;
      state = audit_state(set_t'(s));
      for (int w = 0; w < NUM_WAYS; w++) begin
        pt_slice_pkg::slice_tag_t entry;
        tag_record_t record;
        tag_meta_t meta;
        line_addr_t line;
        entry  = audit_entry(w, set_t'(s));
        record = audit_record(w, set_t'(s));

        // Count an entry with a tag error by its state bits and record
        if (tag_error(entry, meta)) begin
          errors_left++;
          if (!state.valid[w]) continue;
          valid_lines++;
          meta          = '0;
          meta.valid    = 1'b1;
          meta.retained = record.retained;
          meta.src_set  = record.src_set;
        end else begin
          if (meta.valid != state.valid[w]) begin
            fail($sformatf("set %0d way %0d: tag valid %0d, state valid %0d", s, w, meta.valid,
                           state.valid[w]));
          end
          if (record != tag_record_t'({meta.valid && meta.retained, meta.valid ? meta.src_set : '0})) begin
            fail($sformatf("set %0d way %0d: record %0d/%0d, entry %0d/%0d/%0d", s, w,
                           record.retained, record.src_set, meta.valid, meta.retained,
                           meta.src_set));
          end
          if (!meta.valid) continue;
          valid_lines++;
          if (meta.part != state.part[w]) begin
            fail($sformatf("set %0d way %0d: tag partition %0d, state partition %0d", s, w,
                           meta.part, state.part[w]));
          end
          line = {entry.tag, meta.retained ? meta.src_set : set_t'(s)};
          if (!copies.exists(line)) copies[line] = 0;
          copies[line]++;
          if (copies[line] > 1) fail($sformatf("line %h has %0d valid copies", line, copies[line]));
        end
        if (meta.retained) begin
          int unsigned key;
          retained_lines++;
          if (meta.src_set == set_t'(s)) fail($sformatf("set %0d way %0d retained in its home set", s, w));
          key = int'(meta.src_set) * NUM_SETS + s;
          if (!ret_count.exists(key)) ret_count[key] = 0;
          ret_count[key]++;
        end
      end
    end
    for (int s = 0; s < NUM_SETS; s++) begin
      sct_row_t row;
      row = sct_row_t'(dut.u_core.u_lookup.u_sct.u_ram.g_flops.mem_r[s]);
      for (int k = 0; k < SCT_K; k++) begin
        int unsigned key;
        int unsigned held;
        if (!row[k].valid) continue;
        pointers_seen++;
        key  = s * NUM_SETS + int'(row[k].dest);
        held = ret_count.exists(key) ? ret_count[key] : 0;
        if (int'(row[k].count) != held) begin
          fail($sformatf("SCT set %0d slot %0d to %0d counts %0d, %0d lines are retained there", s,
                         k, row[k].dest, row[k].count, held));
        end
        if (ret_count.exists(key)) ret_count.delete(key);
        for (int j = 0; j < k; j++) begin
          if (row[j].valid && row[j].dest == row[k].dest)
            fail($sformatf("SCT set %0d has two pointers to %0d", s, row[k].dest));
        end
      end
    end
    foreach (ret_count[key]) begin
      fail($sformatf("%0d lines of set %0d retained in set %0d have no pointer", ret_count[key],
                     key / NUM_SETS, key % NUM_SETS));
    end
    if ((valid_lines == 0) != empty) begin
      fail($sformatf("o_empty %0d with %0d valid lines", empty, valid_lines));
    end
    if (dut.u_core.u_ctrl.line_count_r != valid_lines) begin
      fail($sformatf("line count %0d, %0d valid lines", dut.u_core.u_ctrl.line_count_r, valid_lines));
    end
    $display("[%0d] audit: %0d valid lines, %0d retained, %0d pointers, %0d tag errors left",
             cycle, valid_lines, retained_lines, pointers_seen, errors_left);
  endfunction

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Settings and address pool
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", num_requests)) num_requests = 4000;
    if (!$value$plusargs("sets=%d", num_sets_used)) num_sets_used = 4;
    if (!$value$plusargs("tags=%d", num_tags_used)) num_tags_used = 24;
    if (!$value$plusargs("outstanding=%d", max_outstanding)) max_outstanding = 48;
    if (!$value$plusargs("read_pct=%d", read_pct)) read_pct = 55;
    if (!$value$plusargs("na_pct=%d", na_pct)) na_pct = 10;
    if (!$value$plusargs("full_pct=%d", full_pct)) full_pct = 40;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("mem_ready_pct=%d", mem_ready_pct)) mem_ready_pct = 80;
    if (!$value$plusargs("min_latency=%d", min_latency)) min_latency = 4;
    if (!$value$plusargs("max_latency=%d", max_latency)) max_latency = 80;
    if (!$value$plusargs("mask_change_pct=%d", mask_change_pct)) mask_change_pct = 0;
    if (!$value$plusargs("narrow=%d", narrow_masks)) narrow_masks = 1;
    if (!$value$plusargs("enable=%d", cache_enable)) cache_enable = 1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("same_line_pct=%d", same_line_pct)) same_line_pct = 10;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("toggle_pct=%d", toggle_pct)) toggle_pct = 0;
    if (!$value$plusargs("retention=%d", retention)) retention = 0;
    if (!$value$plusargs("tag_inj=%d", tag_inj)) tag_inj = 0;
    if (!$value$plusargs("directed=%s", directed)) directed = "";
    if (!$value$plusargs("hold_walk=%d", hold_walk)) hold_walk = 0;
    if (!$value$plusargs("credit_delay=%d", credit_delay)) credit_delay = 0;
    if (!$value$plusargs("walk_pct=%d", walk_pct)) walk_pct = 0;
    if (!$value$plusargs("slice_id=%d", slice_id)) slice_id = 0;
    if (!$value$plusargs("latency=%d", latency_case)) latency_case = 0;
    if (!$value$plusargs("not_ready_pct=%d", not_ready_pct)) not_ready_pct = 0;
    void'($urandom(seed));
    $display("slice testbench: seed %0d, %0d requests over %0d sets x %0d tags, enable %0d", seed,
             num_requests, num_sets_used, num_tags_used, cache_enable);

    // Lines of a few sets with more tags than ways, so sets overflow
    for (int s = 0; s < int'(num_sets_used); s++) begin
      set_t set_index;
      set_index = set_t'($urandom);
      for (int t = 0; t < int'(num_tags_used); t++) begin
        lines.push_back({tag_t'($urandom), set_index});
      end
    end
    last_line = lines[0];
    dir_a     = lines[0];
    dir_b     = lines[1];
    if (directed != "") $display("directed test %s: line A %h, line B %h", directed, dir_a, dir_b);
  end

  // Configuration
  function automatic cfg_t initial_cfg();
    cfg_t value;
    value                = '0;
    value.enable         = cache_enable[0];
    value.slices_log2    = 2'd0;
    value.policy_plru    = seed[0];
    value.ret_enable     = retention != 0;
    value.probe_parallel = retention == 2;
    value.alpha          = ALPHA_RESET;
    value.sct_limit      = 3'd4;
    for (int p = 0; p < NUM_PARTS; p++) value.part_mask[p] = random_mask();
    value.car_size  = '0;
    value.lock_mask = '0;
    return value;
  endfunction

  // Tag injections: one bit of the tag or its parity, one meta bit (corrected), or two meta
  // bits (uncorrectable). Two bits of the tag would pass the parity check and alias another
  // line, so no injection flips them.
  int unsigned injections = 0;
  logic        init_flip_pending = 1'b0;
  int unsigned init_flip_bit = 0;

  function automatic inj_t random_tag_flip();
    inj_t        value;
    int unsigned kind;
    value     = '0;
    value.arm = 1'b1;
    value.tag = 1'b1;
    kind      = $urandom % 3;
    unique case (kind)
      0: value.bit_a = 9'(TAG_META_W + TAG_META_ECC_W + $urandom % (TAG_W + 1));
      1: value.bit_a = 9'($urandom % (TAG_META_W + TAG_META_ECC_W));
      default: begin
        value.two_bits = 1'b1;
        value.bit_a    = 9'($urandom % (TAG_META_W + TAG_META_ECC_W));
        value.bit_b    = 9'((int'(value.bit_a) + 1 + $urandom % (TAG_META_W + TAG_META_ECC_W - 1))
                            % (TAG_META_W + TAG_META_ECC_W));
      end
    endcase
    return value;
  endfunction

  // The initialization walk writes the 16 ways of a set at once, and only way 0 of the first
  // set takes an injection armed before it
  function automatic void check_init_flip();
    pt_slice_pkg::slice_tag_t clean;
    int unsigned flipped;
    clean   = tag_encode('0, '0);
    flipped = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        pt_slice_pkg::slice_tag_t entry;
        entry = audit_entry(w, set_t'(s));
        if (entry == clean) continue;
        flipped++;
        if (w != 0 || (entry ^ clean) != (SLICE_TAG_W'(1) << init_flip_bit)) begin
          fail($sformatf("initialization walk: set %0d way %0d holds %h after a flip of bit %0d",
                         s, w, entry, init_flip_bit));
        end
      end
    end
    if (flipped != 1) fail($sformatf("initialization walk: %0d entries flipped, not 1", flipped));
    $display("[%0d] initialization walk took the injection in way 0 alone", cycle);
  endfunction


  // Directed tag-error tests (+directed=NAME) on the lines of one set. A tag bit of the first
  // line installed is flipped, and each test checks that the slice reports that one flipped
  // entry exactly once and never writes it back.
  //   wr8_home_dirty  a read of B misses first, then a full write of A installs A dirty with
  //                   the flip; B's select takes A's way, and reads of the set follow it
  //   wr8_home_clean  the same with a read of A, so A is clean
  //   wr10_walk_hold  a read of A finds the flip, and a walker hold of A's way rises while
  //                   that read's invalidation is in P1; the testbench then inspects and
  //                   invalidates the way as the walker does
  localparam int unsigned TAG_ERR_SRC = 2;
  localparam int unsigned FLIP_BIT = TAG_META_W + TAG_META_ECC_W + 4;
  localparam int unsigned DIR_BURST = 12;
  localparam int unsigned DIR_LONG_LATENCY = 400;

  int unsigned     dir_step = 0;
  logic            dir_done = 1'b0;
  longint unsigned dir_wait = 0;
  int unsigned     dir_burst = 0;
  int unsigned     tag_reports = 0;
  logic            dir_select_seen = 1'b0;
  function automatic logic directed_read(input line_addr_t addr, input int unsigned latency,
                                         output line_req_t next);
    int slot_index;
    next       = '0;
    slot_index = find_free_read();
    if (slot_index < 0) return 1'b0;
    next.kind          = REQ_READ;
    next.addr          = addr;
    next.port          = port_t'(slot_index / ROB_LINES);
    next.tag           = ROB_W'(slot_index % ROB_LINES);
    next.wmask         = '1;
    line_latency[addr] = latency;
    return 1'b1;
  endfunction

  function automatic logic directed_write(input line_addr_t addr, output line_req_t next);
    int slot_index;
    next       = '0;
    slot_index = find_free_write();
    if (slot_index < 0) return 1'b0;
    next.kind  = REQ_WRITE;
    next.addr  = addr;
    next.port  = port_t'(slot_index / WTRK_DEPTH);
    next.tag   = ROB_W'(slot_index % WTRK_DEPTH);
    next.wmask = '1;
    next.wdata = random_line();
    return 1'b1;
  endfunction

  // Give the next request of the script, or none yet
  function automatic logic directed_request(output line_req_t next);
    next = '0;
    if (dir_done) return 1'b0;
    if (directed == "wr10_walk_hold") begin
      unique case (dir_step)
        0: begin
          dir_step = 1;
          return directed_read(dir_a, 8, next);
        end
        1: begin
          if (outstanding != 0 || !idle) return 1'b0;
          $display("[%0d] %s: reading A again, with its tag flipped", cycle, directed);
          dir_step = 2;
          return directed_read(dir_a, 8, next);
        end
        default: begin
          dir_done = 1'b1;
          return 1'b0;
        end
      endcase
    end

    // The wr8 tests: B first with a long latency, then A, then reads of the set behind B's
    // select
    unique case (dir_step)
      0: begin
        dir_step = 1;
        return directed_read(dir_b, 150, next);
      end
      1: begin
        dir_step = 2;
        if (directed == "wr8_home_dirty") return directed_write(dir_a, next);
        return directed_read(dir_a, 8, next);
      end
      2: begin
        if (!dir_select_seen) return 1'b0;
        if (dir_burst == DIR_BURST) begin
          dir_step = 3;
          return 1'b0;
        end
        dir_burst++;
        return directed_read(lines[2+(dir_burst-1)%(lines.size()-2)], DIR_LONG_LATENCY, next);
      end
      default: begin
        dir_done = 1'b1;
        return 1'b0;
      end
    endcase
  endfunction

  // Watch the error reports and the select of B's fill
  function automatic void directed_watch();
    if (err_valid[TAG_ERR_SRC]) begin
      tag_reports++;
      $display("[%0d] tag error report %0d: set %0d way %0d line %h syndrome %h", cycle,
               tag_reports, err[TAG_ERR_SRC].set, err[TAG_ERR_SRC].way, err[TAG_ERR_SRC].addr,
               err[TAG_ERR_SRC].syndrome);
    end
    if (dut.u_core.u_lookup.p2_valid_r && dut.u_core.u_lookup.p2_pass_r.kind == pt_slice_pkg::PASS_SELECT &&
        dut.u_core.u_lookup.p2_pass_r.addr == dir_b && !dir_select_seen) begin
      $display("[%0d] %s: select of B in P2", cycle, directed);
      dir_select_seen = 1'b1;
    end
  endfunction

  // Check the outcome before the read-back: one report of the flipped entry, no write-back,
  // and A's written data is gone with its entry
  function automatic void directed_check();
    $display("[%0d] %s: %0d tag error reports, %0d write-backs", cycle, directed, tag_reports,
             mem_writes);
    if (injections != 1) fail($sformatf("%0d injections done, not 1", injections));
    if (tag_reports != 1) begin
      fail($sformatf("%0d tag error reports of one flipped entry", tag_reports));
    end
    if (mem_writes != 0) fail($sformatf("%0d write-backs, none expected", mem_writes));
    if (directed == "wr8_home_dirty") model_line.delete(dir_a);
  endfunction

  // Stand in for the walker in wr10_walk_hold: hold A's way from the cycle after the read's
  // invalidation is raised, inspect it, and invalidate it without write-back on an error
  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_INSPECT,
    WALK_INSPECT_WAIT,
    WALK_INVAL,
    WALK_INVAL_WAIT,
    WALK_DONE
  } dir_walk_e;

  dir_walk_e       walk_state = WALK_IDLE;
  longint unsigned walk_wait = 0;
  walk_res_t       walk_entry;

  always @(posedge clk) begin
    if (directed == "wr10_walk_hold" && rst_n) begin
      if (wop_valid && wop_ready) wop_valid <= 1'b0;
      unique case (walk_state)
        WALK_IDLE: begin
          if (dut.u_core.u_lookup.o_inval_valid) begin
            $display("[%0d] wr10_walk_hold: invalidation of set %0d way %0d raised, holding it",
                     cycle, dut.u_core.u_lookup.o_inval_set, dut.u_core.u_lookup.o_inval_way);
            hold_valid[0] <= 1'b1;
            hold_set[0]   <= dut.u_core.u_lookup.o_inval_set;
            hold_way[0]   <= dut.u_core.u_lookup.o_inval_way;
            walk_state    <= WALK_INSPECT;
          end
        end
        WALK_INSPECT: begin
          if (cycle >= walk_wait) begin
            wop_valid <= 1'b1;
            wop       <= '{kind: WOP_INSPECT, hold: '0, set: hold_set[0], way: hold_way[0],
                           writeback: 1'b0, entry: '0, addr: '0, part: '0};
            walk_state <= WALK_INSPECT_WAIT;
          end
        end
        WALK_INSPECT_WAIT: begin
          if (wres_valid) begin
            $display("[%0d] wr10_walk_hold: inspection answered %s", cycle, wres.kind.name());
            walk_entry = wres;
            walk_wait  = cycle + 8;
            walk_state <= (wres.kind == WRES_ERROR) ? WALK_INVAL : WALK_INSPECT;
          end
        end
        WALK_INVAL: begin
          if (cycle >= walk_wait) begin
            wop_valid <= 1'b1;
            wop <= '{kind: WOP_INVAL, hold: '0, set: hold_set[0], way: hold_way[0],
                     writeback: 1'b0, entry: walk_entry.entry, addr: {walk_entry.tag, hold_set[0]},
                     part: '0};
            walk_state <= WALK_INVAL_WAIT;
          end
        end
        WALK_INVAL_WAIT: begin
          if (wres_valid) begin
            $display("[%0d] wr10_walk_hold: invalidation answered %s", cycle, wres.kind.name());
            walk_wait = cycle + 8;
            if (wres.kind == WRES_DONE) begin
              hold_valid[0] <= 1'b0;
              walk_state    <= WALK_DONE;
            end else begin
              walk_state <= WALK_INVAL;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Clear the slice-side model after a reset: the cache is empty and DRAM keeps its data
  function automatic void reset_model();
    model_line.delete();
    overlaps.delete();
    beats.delete();
    for (int i = 0; i < READ_SLOTS; i++) reads[i].busy = 1'b0;
    for (int i = 0; i < WRITE_SLOTS; i++) writes[i].busy = 1'b0;
    mrd_busy = '0;
    reads_of_line.delete();
    outstanding = 0;
  endfunction

  // Directed case after the read-back, with the testbench standing in for the set walker. A
  // read miss whose set has a valid pointer is accepted, and the read hold rises before its
  // probe reaches the arbiter, as when the poisoned-line slots fill. A walk clean of a dirty
  // line is then offered. The hold stays up until the clean is taken, as it would with the
  // slots' operations queued behind it, so the clean must be taken while the probe waits.
  localparam int unsigned HOLD_TAKE_LIMIT = 200;
  localparam int unsigned HOLD_STEP_LIMIT = 2000;

  typedef enum logic [3:0] {
    HOLD_OFF,
    HOLD_WRITE,
    HOLD_WRITE_WAIT,
    HOLD_FIND,
    HOLD_READ,
    HOLD_PROBE,
    HOLD_OFFER,
    HOLD_RESULT,
    HOLD_PUSH,
    HOLD_DRAIN,
    HOLD_DONE
  } hold_step_e;

  hold_step_e  hold_step = HOLD_OFF;
  int unsigned hold_cycles = 0;
  line_addr_t  hold_line = '0;
  set_t        hold_line_set = '0;
  way_t        hold_line_way = '0;
  line_addr_t  hold_miss = '0;
  logic        hold_miss_taken = 1'b0;

  function automatic tag_t fresh_tag();
    tag_t tag;
    logic used;
    do begin
      tag  = tag_t'($urandom);
      used = 1'b0;
      foreach (lines[i]) if (lines[i][LINE_ADDR_W-1:SET_W] == tag) used = 1'b1;
    end while (used);
    return tag;
  endfunction

  // Way that holds a line valid and not retained in its home set, or -1
  function automatic int find_way(input line_addr_t line);
    set_t set_idx;
    set_idx = line[SET_W-1:0];
    for (int w = 0; w < NUM_WAYS; w++) begin
      pt_slice_pkg::slice_tag_t entry;
      tag_meta_t meta;
      entry = audit_entry(w, set_idx);
      if (!tag_error(entry, meta) && meta.valid && !meta.retained &&
          entry.tag == line[LINE_ADDR_W-1:SET_W]) begin
        return w;
      end
    end
    return -1;
  endfunction

  // First set whose SCT row has a valid pointer, or -1
  function automatic int find_pointer_set();
    for (int s = 0; s < NUM_SETS; s++) begin
      sct_row_t row;
      row = sct_row_t'(dut.u_core.u_lookup.u_sct.u_ram.g_flops.mem_r[s]);
      for (int k = 0; k < SCT_K; k++) if (row[k].valid) return s;
    end
    return -1;
  endfunction

  function automatic void hold_fail(input string msg);
    fail(msg);
    $fatal(1, "FAIL seed %0d: read-hold case: %s", seed, msg);
  endfunction

  // Maintenance walks under traffic (+walk_pct). A clean or clean-invalidate of every line
  // must, when done, leave DRAM equal to the model for every line that no write touched
  // since its start, because done waits for the credit of the walk's last write-back. A
  // set/way clean-invalidate must inspect its way when it names this slice's number on
  // i_slice_id and do nothing when it names another.
  function automatic walk_cmd_t new_walk();
    walk_cmd_t command;
    command       = '0;
    mwalk_kind    = mwalk_e'($urandom % 4);
    command.kind  = WCMD_MAINT;
    command.op    = (mwalk_kind == MWALK_CLEAN_ALL) ? 2'd1 : 2'd3;
    command.scope = MSCOPE_ALL;
    command.slice = slice_t'(slice_id);
    if (mwalk_kind inside {MWALK_SETWAY_OWN, MWALK_SETWAY_OTHER}) begin
      mwalk_set     = lines[$urandom%lines.size()][SET_W-1:0];
      mwalk_way     = way_t'($urandom);
      command.scope = MSCOPE_SETWAY;
      command.set   = mwalk_set;
      command.way   = mwalk_way;
      if (mwalk_kind == MWALK_SETWAY_OTHER) command.slice = slice_t'(slice_id + 1 + $urandom % 3);
    end
    mwalk_running = 1'b1;
    mwalk_started = cycle;
    mwalk_ops     = 0;
    mwalk_way_ops = 0;
    mwalk_touched.delete();
    for (int w = 0; w < WRITE_SLOTS; w++) begin
      if (writes[w].busy) mwalk_touched[writes[w].addr] = 1'b1;
    end
    $display("[%0d] walk %s started (set %0d way %0d, slice %0d)", cycle, mwalk_kind.name(),
             command.set, command.way, command.slice);
    return command;
  endfunction

  function automatic void finish_walk();
    int unsigned checked;
    checked = 0;
    if (mwalk_kind inside {MWALK_CLEAN_ALL, MWALK_FLUSH_ALL}) begin
      foreach (lines[i]) begin
        if (mwalk_touched.exists(lines[i])) continue;
        checked++;
        if (dram_line(lines[i]) != model_value(lines[i])) begin
          fail($sformatf("line %h differs in DRAM when the walk is done", lines[i]));
        end
      end
    end
    if (mwalk_kind == MWALK_SETWAY_OWN && mwalk_way_ops == 0) begin
      fail($sformatf("set/way walk of this slice left set %0d way %0d alone", mwalk_set,
                     mwalk_way));
    end
    if (mwalk_kind == MWALK_SETWAY_OTHER && mwalk_ops != 0) begin
      fail($sformatf("set/way walk of another slice issued %0d operations here", mwalk_ops));
    end
    mwalk_running = 1'b0;
    last_progress = cycle;
    walks_done++;
    $display("[%0d] walk %s done after %0d cycles, %0d operations, %0d lines checked", cycle,
             mwalk_kind.name(), cycle - mwalk_started, mwalk_ops, checked);
  endfunction

  // Unloaded read hit latency (+latency=1), after the read-back: a line written whole is read
  // once, and its halves must leave HIT_LATENCY and HIT_LATENCY + 1 cycles after the request
  // was on the request pins
  localparam int unsigned HIT_LATENCY = 9;

  typedef enum logic [2:0] {
    LAT_OFF,
    LAT_WRITE,
    LAT_SETTLE,
    LAT_READ,
    LAT_WAIT,
    LAT_DONE
  } lat_step_e;

  lat_step_e       lat_step = LAT_OFF;
  line_addr_t      lat_line = '0;
  port_t           lat_port = '0;
  logic [ROB_W-1:0] lat_slot = '0;
  longint unsigned lat_sent = 0;
  logic            lat_half0 = 1'b0;

  function automatic void check_latency(input rd_resp_t resp);
    longint unsigned took;
    took = cycle - (lat_sent + 1);
    $display("[%0d] latency case: half %0d of the hit %0d cycles after its request", cycle,
             resp.half, took);
    if (resp.half != lat_half0 || took != HIT_LATENCY + longint'(resp.half)) begin
      fail($sformatf("hit half %0d took %0d cycles, expected half %0d after %0d", resp.half, took,
                     lat_half0, HIT_LATENCY + int'(lat_half0)));
    end
    lat_half0 = 1'b1;
    if (resp.half) lat_step = LAT_DONE;
  endfunction

  // Main sequence
  typedef enum logic [1:0] {
    PHASE_RESET,
    PHASE_INIT,
    PHASE_TRAFFIC
  } phase_e;

  phase_e      phase = PHASE_RESET;
  int unsigned phase_cycles = 0;
  line_req_t   next_req;
  logic        have_next = 1'b0;
  int unsigned accepted_requests = 0;
  logic        draining = 1'b0;
  logic        readback = 1'b0;
  int unsigned readback_index = 0;
  int unsigned gap = 0;

  always @(posedge clk) begin
    int picked;
    cycle++;
    phase_cycles++;

    // Reset, then wait for the initialization walk
    if (phase == PHASE_RESET) begin
      rst_n       <= 1'b0;
      req_valid   <= 1'b0;
      rd_credit   <= 1'b0;
      wack_credit <= 1'b0;
      mrd_credit  <= 1'b0;
      fill_valid  <= 1'b0;
      wb_credit   <= 1'b0;
      reset_channels();
      if (phase_cycles == 1) begin
        cfg <= initial_cfg();
        reset_model();
        inj <= '0;
        if (tag_inj != 0 && injections == 0) begin
          init_flip_bit     = $urandom % SLICE_TAG_W;
          init_flip_pending = 1'b1;
          inj <= '{arm: 1'b1, tag: 1'b1, two_bits: 1'b0, bit_a: 9'(init_flip_bit), bit_b: '0};
        end
      end
      if (phase_cycles >= 8) begin
        rst_n <= 1'b1;
        phase        = PHASE_INIT;
        phase_cycles = 0;
      end
    end else if (phase == PHASE_INIT) begin
      if (init_done) begin
        $display("[%0d] initialization done", cycle);
        if (!empty) fail("o_empty low after initialization");
        if (init_flip_pending) begin
          check_init_flip();
          init_flip_pending = 1'b0;
        end
        phase         = PHASE_TRAFFIC;
        last_progress = cycle;
        if (directed != "") begin
          inj <= '{arm: 1'b1, tag: 1'b1, two_bits: 1'b0, bit_a: 9'(FLIP_BIT), bit_b: '0};
        end
      end else if (phase_cycles > INIT_TIMEOUT) begin
        $fatal(1, "FAIL seed %0d: o_init_done did not rise within %0d cycles", seed, INIT_TIMEOUT);
      end
    end

    // Count an injection when it is done, and drop ARM for a cycle
    if (inj.arm && inj_done) begin
      inj.arm <= 1'b0;
      injections++;
    end

    // Handshakes of this edge, sampled before the design updates. The read-hold case waits
    // for its miss to be granted at P0.
    if (phase == PHASE_TRAFFIC && directed != "") directed_watch();
    if (hold_step == HOLD_READ && dut.u_core.i_req_valid && dut.u_core.o_req_pop &&
        dut.u_core.i_req.addr == hold_miss) begin
      hold_miss_taken = 1'b1;
    end
    if (phase == PHASE_TRAFFIC) begin
      if (req_credit) begin
        req_credits++;
        if (req_credits > REQ_CREDITS) fail("request credit returned beyond the buffer's depth");
      end
      if (rd_valid) begin
        if (lat_step == LAT_WAIT && rd.port == lat_port && rd.slot == lat_slot) begin
          check_latency(rd);
        end
        check_read(rd);
        rd_held++;
        if (rd_held + rd_due.size() > RD_CREDITS) fail("read half sent without a credit");
      end
      if (wack_valid) begin
        check_wack(wack);
        wack_held++;
        if (wack_held + wack_due.size() > WACK_CREDITS) fail("write ack sent without a credit");
      end
      if (mrd_valid) begin
        accept_mem_read(mrd);
        mrd_held++;
        if (mrd_held + mrd_due.size() > MRD_CREDITS) fail("memory read sent without a credit");
      end
      if (wb_valid) begin
        accept_write_back(wb);
        if (wb_held.size() + wb_due.size() > WB_CREDITS) fail("write-back sent without a credit");
      end
      if (fill_valid) begin
        // A fill may come after every request was answered, when a probe served its MSHR
        last_progress = cycle;
        mrd_beats_left[fill.idx]--;
        if (mrd_beats_left[fill.idx] == 0) begin
          mrd_busy[fill.idx] = 1'b0;
          reads_of_line[mrd_line[fill.idx]]--;
        end
      end
    end

    // Walks: operations of the walker taken by the pipeline, status and completion
    walk_start <= 1'b0;
    if (phase == PHASE_TRAFFIC) begin
      if (mwalk_running && dut.wop_valid && dut.wop_ready) begin
        mwalk_ops++;
        if (dut.wop.set == mwalk_set && dut.wop.way == mwalk_way) mwalk_way_ops++;
      end
      if (walk_done && !mwalk_running) fail("o_walk_done without a walk");
      if (mwalk_running && cycle >= mwalk_started + WALK_BUSY_LAG && !walk_busy) begin
        fail("o_walk_busy low while a walk runs");
      end
      if (walk_done && mwalk_running) begin
        finish_walk();
        cfg.noretain <= 1'b0;
      end
    end

    // Reset in mid-traffic: the cache loses everything, DRAM keeps what it was given
    if (reset_at != 0 && accepted_requests >= reset_at && phase == PHASE_TRAFFIC) begin
      $display("[%0d] reset in mid-traffic after %0d requests", cycle, accepted_requests);
      reset_at = 0;
      reset_model();
      mwalk_running = 1'b0;
      have_next    = 1'b0;
      phase        = PHASE_RESET;
      phase_cycles = 0;
      reset_channels();
      rst_n       <= 1'b0;
      req_valid   <= 1'b0;
      fill_valid  <= 1'b0;
      rd_credit   <= 1'b0;
      wack_credit <= 1'b0;
      mrd_credit  <= 1'b0;
      wb_credit   <= 1'b0;
    end

    if (phase == PHASE_TRAFFIC) begin
      // Next request: hold the offered one until it is taken
      if (gap != 0) gap--;
      else if (!have_next && !draining && directed != "") begin
        have_next = directed_request(next_req);
      end else if (!have_next && !draining && accepted_requests < num_requests
               && outstanding < max_outstanding) begin
        have_next = make_request(next_req);
      end
      if (!have_next && readback && readback_index < lines.size()
          && outstanding < max_outstanding) begin
        int slot_index;
        slot_index = find_free_read();
        if (slot_index >= 0) begin
          next_req       = '0;
          next_req.kind  = REQ_READ;
          next_req.addr  = lines[readback_index];
          next_req.port  = port_t'(slot_index / ROB_LINES);
          next_req.tag   = ROB_W'(slot_index % ROB_LINES);
          next_req.wmask = '1;
          have_next      = 1'b1;
          readback_index++;
        end
      end
      // Walks start at random until the read-back; the controller raises noretain with the
      // start
      if (walk_pct != 0 && !mwalk_running && !readback && hold_step == HOLD_OFF &&
          $urandom % 10000 < walk_pct) begin
        walk_cmd     <= new_walk();
        walk_start   <= 1'b1;
        cfg.noretain <= 1'b1;
      end

      // Latency case, once the read-back and any read-hold case have drained
      if (latency_case != 0 && lat_step == LAT_OFF && readback && readback_index >= lines.size()
          && outstanding == 0 && !have_next && beats.size() == 0 && !mwalk_running
          && (hold_walk == 0 || hold_step == HOLD_DONE)) begin
        $display("[%0d] latency case: starting", cycle);
        lat_step = LAT_WRITE;
      end
      unique case (lat_step)
        LAT_WRITE: begin
          int slot_index;
          slot_index = find_free_write();
          if (slot_index >= 0) begin
            lat_line       = {fresh_tag(), lines[0][SET_W-1:0]};
            next_req       = '0;
            next_req.kind  = REQ_WRITE;
            next_req.addr  = lat_line;
            next_req.port  = port_t'(slot_index / WTRK_DEPTH);
            next_req.tag   = ROB_W'(slot_index % WTRK_DEPTH);
            next_req.wmask = '1;
            next_req.wdata = random_line();
            have_next      = 1'b1;
            lat_step       = LAT_SETTLE;
          end
        end
        LAT_SETTLE: begin
          if (!have_next && outstanding == 0 && beats.size() == 0 && idle) lat_step = LAT_READ;
        end
        LAT_READ: begin
          int slot_index;
          slot_index = find_free_read();
          if (slot_index >= 0) begin
            next_req       = '0;
            next_req.kind  = REQ_READ;
            next_req.addr  = lat_line;
            next_req.port  = port_t'(slot_index / ROB_LINES);
            next_req.tag   = ROB_W'(slot_index % ROB_LINES);
            next_req.wmask = '1;
            lat_port       = next_req.port;
            lat_slot       = next_req.tag;
            lat_half0      = 1'b0;
            have_next      = 1'b1;
            lat_step       = LAT_WAIT;
          end
        end
        default: ;
      endcase

      // Directed read-hold case, once the read-back has drained
      if (hold_walk != 0 && hold_step == HOLD_OFF && readback && readback_index >= lines.size()
          && outstanding == 0 && !have_next && beats.size() == 0) begin
        $display("[%0d] read-hold case: starting", cycle);
        hold_step   = HOLD_WRITE;
        hold_cycles = 0;
        cfg.noretain <= 1'b1;
      end
      if (hold_step != HOLD_OFF && hold_step != HOLD_DONE) begin
        hold_cycles++;
        if (hold_cycles > HOLD_STEP_LIMIT) hold_fail($sformatf("stuck in step %s", hold_step.name()));
        unique case (hold_step)
          // Write a new line whole, so it is cached dirty
          HOLD_WRITE: begin
            int slot_index;
            slot_index = find_free_write();
            if (slot_index >= 0) begin
              hold_line      = {fresh_tag(), lines[0][SET_W-1:0]};
              next_req       = '0;
              next_req.kind  = REQ_WRITE;
              next_req.addr  = hold_line;
              next_req.port  = port_t'(slot_index / WTRK_DEPTH);
              next_req.tag   = ROB_W'(slot_index % WTRK_DEPTH);
              next_req.wmask = '1;
              next_req.wdata = random_line();
              have_next      = 1'b1;
              hold_step      = HOLD_WRITE_WAIT;
            end
          end
          HOLD_WRITE_WAIT: begin
            if (!have_next && outstanding == 0 && beats.size() == 0 && idle) hold_step = HOLD_FIND;
          end
          // Hold the dirty line's way and address, and pick a miss in a set with a pointer
          HOLD_FIND: begin
            int way;
            int pointer_set;
            way         = find_way(hold_line);
            pointer_set = find_pointer_set();
            if (way < 0) hold_fail($sformatf("line %h was not cached by its write", hold_line));
            if (pointer_set < 0) hold_fail("no set has a valid pointer to probe");
            hold_line_set      = hold_line[SET_W-1:0];
            hold_line_way      = way_t'(way);
            hold_miss          = {fresh_tag(), set_t'(pointer_set)};
            hold_valid[0]      <= 1'b1;
            hold_set[0]        <= hold_line_set;
            hold_way[0]        <= hold_line_way;
            hold_addr_valid[0] <= 1'b1;
            hold_addr[0]       <= hold_line;
            $display("[%0d] read-hold case: dirty line %h in set %0d way %0d, miss %h", cycle,
                     hold_line, hold_line_set, way, hold_miss);
            hold_step = HOLD_READ;
          end
          // Raise the read hold in the cycle after the miss is taken, before its P3
          HOLD_READ: begin
            if (hold_miss_taken) begin
              read_hold <= 1'b1;
              hold_cycles = 0;
              hold_step   = HOLD_PROBE;
            end else if (!have_next) begin
              int slot_index;
              slot_index = find_free_read();
              if (slot_index >= 0) begin
                next_req       = '0;
                next_req.kind  = REQ_READ;
                next_req.addr  = hold_miss;
                next_req.port  = port_t'(slot_index / ROB_LINES);
                next_req.tag   = ROB_W'(slot_index % ROB_LINES);
                next_req.wmask = '1;
                have_next      = 1'b1;
              end
            end
          end
          // Offer the clean once the probe waits at the arbiter
          HOLD_PROBE: begin
            if (hold_cycles >= 8) begin
              walk_op_t clean;
              if (!dut.u_core.probe_valid) hold_fail("the miss has no probe waiting under the read hold");
              clean      = '0;
              clean.kind = WOP_CLEAN;
              clean.set  = hold_line_set;
              clean.way  = hold_line_way;
              clean.addr = hold_line;
              wop       <= clean;
              wop_valid <= 1'b1;
              hold_cycles = 0;
              hold_step   = HOLD_OFFER;
            end
          end
          HOLD_OFFER: begin
            if (wop_valid && wop_ready) begin
              $display("[%0d] read-hold case: clean taken after %0d cycles", cycle, hold_cycles);
              wop_valid <= 1'b0;
              hold_cycles = 0;
              hold_step   = HOLD_RESULT;
            end else if (hold_cycles > HOLD_TAKE_LIMIT) begin
              hold_fail($sformatf(
                        "walk clean not taken in %0d cycles while a probe waits on the read hold",
                        HOLD_TAKE_LIMIT));
            end
          end
          // The slots behind the clean would now drain, which ends the hold
          HOLD_RESULT: begin
            if (wres_valid && wres.hold == '0) begin
              if (wres.kind != WRES_DONE || !wres.readout) begin
                hold_fail($sformatf("clean of dirty line %h answered %s, read-out %0d", hold_line,
                                    wres.kind.name(), wres.readout));
              end
              read_hold <= 1'b0;
              hold_step = HOLD_PUSH;
            end
          end
          HOLD_PUSH: begin
            if (wb_push_valid && wb_push_addr == hold_line) begin
              hold_valid      <= '0;
              hold_addr_valid <= '0;
              hold_step = HOLD_DRAIN;
            end
          end
          // The miss is answered once the hold drops, and the clean wrote the line back
          HOLD_DRAIN: begin
            if (outstanding == 0 && beats.size() == 0 && idle) begin
              if (dram_line(hold_line) != model_value(hold_line)) begin
                fail($sformatf("line %h in DRAM differs from the model after its clean", hold_line));
              end
              cfg.noretain <= 1'b0;
              $display("[%0d] read-hold case: done", cycle);
              hold_step = HOLD_DONE;
            end
          end
          default: ;
        endcase
      end

      // Send the next request on a credit; the slice performs requests in the order sent
      req_valid <= 1'b0;
      if (have_next && req_credits != 0) begin
        req_valid <= 1'b1;
        req       <= next_req;
        req_credits--;
        if (lat_step == LAT_WAIT && next_req.kind == REQ_READ && next_req.addr == lat_line) begin
          lat_sent = cycle;
        end
        accept_request(next_req);
        accepted_requests++;
        gap       = gap_max == 0 ? 0 : $urandom % (gap_max + 1);
        have_next = 1'b0;
      end

      // The receivers free their entries at random and return the credits, credit_delay
      // cycles later. A write-back reaches DRAM when its entry is freed.
      if (rd_held != 0 && $urandom % 100 < ready_pct) begin
        rd_held--;
        rd_due.push_back(cycle + credit_delay);
      end
      if (wack_held != 0 && $urandom % 100 < ready_pct) begin
        wack_held--;
        wack_due.push_back(cycle + credit_delay);
      end
      if (mrd_held != 0 && $urandom % 100 < mem_ready_pct) begin
        mrd_held--;
        mrd_due.push_back(cycle + credit_delay);
      end
      if (wb_held.size() != 0 && $urandom % 100 < mem_ready_pct) begin
        retire_write_back();
        wb_due.push_back(cycle + credit_delay);
      end
      rd_credit   <= credit_due(rd_due);
      wack_credit <= credit_due(wack_due);
      mrd_credit  <= credit_due(mrd_due);
      wb_credit   <= credit_due(wb_due);

      // One fill beat a cycle
      picked = pick_beat();
      if (picked >= 0) begin
        fill_valid <= 1'b1;
        fill <= '{
            idx: beats[picked].idx,
            beat: beats[picked].beat,
            err: 1'b0,
            data: beats[picked].data
        };
        beats.delete(picked);
      end else begin
        fill_valid <= 1'b0;
      end

      // Arm tag injections at random until the drain
      if (tag_inj != 0 && !inj.arm && !draining && $urandom % tag_inj == 0) begin
        inj <= random_tag_flip();
      end

      // Partition masks change under traffic
      if (mask_change_pct != 0 && $urandom % 1000 < mask_change_pct) begin
        cfg.part_mask[$urandom%NUM_PARTS] <= random_mask();
        mask_changes++;
      end

      // Cache enable and replacement policy change under traffic
      if (toggle_pct != 0 && $urandom % 1000 < toggle_pct) begin
        if ($urandom % 2 == 0) cfg.enable <= !cfg.enable;
        else cfg.policy_plru <= !cfg.policy_plru;
      end

      // Phases: traffic, drain, read-back of every line, final drain
      if (!draining && (directed != "" ? dir_done : accepted_requests >= num_requests) &&
          !have_next) begin
        draining = 1'b1;
        $display("[%0d] %0d requests accepted, draining", cycle, accepted_requests);
      end
      if (draining && !readback && outstanding == 0 && (directed == "" || idle)) begin
        if (directed != "") directed_check();
        readback = 1'b1;
        $display("[%0d] drained, reading back %0d lines", cycle, lines.size());
      end
      if (readback && readback_index >= lines.size() && outstanding == 0 && !have_next
          && beats.size() == 0 && (hold_walk == 0 || hold_step == HOLD_DONE) && !mwalk_running
          && (latency_case == 0 || lat_step == LAT_DONE)) begin
        if (!idle) begin
          if (cycle - last_progress > 200) begin
            fail($sformatf({"o_idle stays low with nothing in flight: pipeline %0d, input ",
                            "buffer %0d, walker busy %0d, poisoned-line slots idle %0d"},
                           dut.core_idle, dut.req_empty, walk_busy, dut.poison_idle));
          end
        end else begin
          audit_slice();
          if (walk_pct != 0) begin
            $display("[%0d] %0d walks done", cycle, walks_done);
            if (walks_done == 0) fail("no walk took place under traffic");
          end
          if (tag_inj != 0) begin
            $display("[%0d] %0d tag injections done", cycle, injections);
            if (injections < 2) fail("no tag injection took place under traffic");
          end
          $display(
              "[%0d] reads %0d, writes %0d, memory reads %0d, write-backs %0d, mask writes %0d",
              cycle, done_reads, done_writes, mem_reads, mem_writes, mask_changes);
          if (not_ready_pct != 0) begin
            $display("[%0d] not_ready reads %0d failed, %0d served, writes %0d failed, %0d done",
                     cycle, not_ready_reads_failed, not_ready_reads_served,
                     not_ready_writes_failed, not_ready_writes_done);
            if (not_ready_reads_failed + not_ready_writes_failed == 0) begin
              fail("no not_ready request failed");
            end
          end
          if (errors == 0) begin
            $display("PASS seed %0d", seed);
            $finish;
          end else begin
            $fatal(1, "FAIL seed %0d: %0d errors", seed, errors);
          end
        end
      end

      // Deadlock watchdog
      if (outstanding != 0 && cycle - last_progress > STALL_LIMIT) begin
        $display("[%0d] no response for %0d cycles with %0d requests outstanding", cycle,
                 STALL_LIMIT, outstanding);
        for (int i = 0; i < READ_SLOTS; i++) begin
          if (reads[i].busy) begin
            $display("  read port %0d slot %0d line %h since %0d, halves %b", i / ROB_LINES,
                     i % ROB_LINES, reads[i].addr, reads[i].issued, reads[i].halves);
          end
        end
        for (int i = 0; i < WRITE_SLOTS; i++) begin
          if (writes[i].busy) begin
            $display("  write port %0d entry %0d line %h since %0d", i / WTRK_DEPTH,
                     i % WTRK_DEPTH, writes[i].addr, writes[i].issued);
          end
        end
        $fatal(1, "FAIL seed %0d: requests not answered", seed);
      end
      if (cycle > DRAIN_LIMIT + 200 * longint'(num_requests)) begin
        $fatal(1, "FAIL seed %0d: test did not finish", seed);
      end
      if (cycle % 5000 == 0) begin
        $display("[%0d] accepted %0d, reads %0d, writes %0d, outstanding %0d", cycle,
                 accepted_requests, done_reads, done_writes, outstanding);
      end
    end
  end

endmodule
