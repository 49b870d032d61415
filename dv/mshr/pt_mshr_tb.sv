// MSHR file testbench

module pt_mshr_tb;
  import pt_pkg::*;

  // The stimulus runs as one procedure with blocking assignments at the falling edge, and the
  // monitors sample at the rising edge.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned QUIET_CYCLES = 40;
  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;

  // Settings (plusargs)
  int unsigned                seed;
  int unsigned                ready_pct;

  // The memory port returns no read credit while this is set
  logic                       mrd_hold = 1'b0;

  logic                       clk;
  logic                       rst_n;

  logic        [NUM_MSHR-1:0] valid;
  line_addr_t  [NUM_MSHR-1:0] addr;
  logic        [NUM_MSHR-1:0] rd_mergeable;
  logic        [NUM_MSHR-1:0] wr_mergeable;
  logic                       alloc_ready;
  mshr_idx_t                  alloc_idx;
  logic        [NUM_MSHR-1:0] resv_valid;
  set_t        [NUM_MSHR-1:0] resv_set;
  way_t        [NUM_MSHR-1:0] resv_way;
  logic        [NUM_MSHR-1:0] victim_valid;
  line_addr_t  [NUM_MSHR-1:0] victim_addr;
  logic                       cmd_valid;
  mshr_cmd_t                  cmd;
  logic                       mop_valid;
  logic                       mop_ready;
  mop_t                       mop;
  logic                       mres_valid;
  mres_t                      mres;
  logic                       mrd_valid;
  logic                       mrd_credit = 1'b0;
  int unsigned                mrd_held = 0;
  mem_rd_t                    mrd;
  logic                       fill_valid;
  mem_fill_t                  fill;
  logic                       ret_valid;
  logic                       ret_ready;
  rd_resp_t                   ret;
  logic                       wb_valid;
  logic                       wb_ready;
  wb_entry_t                  wb;
  logic                       fwd_valid;
  mshr_fwd_t                  fwd;
  logic                       err_valid;
  err_rep_t                   err;
  logic        [NUM_MSHR-1:0] busy;
  logic        [NUM_MSHR-1:0] free;
  logic                       idle;

  pt_mshr_file dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .o_valid       (valid),
    .o_addr        (addr),
    .o_rd_mergeable(rd_mergeable),
    .o_wr_mergeable(wr_mergeable),
    .o_alloc_ready (alloc_ready),
    .o_alloc_idx   (alloc_idx),
    .o_resv_valid  (resv_valid),
    .o_resv_set    (resv_set),
    .o_resv_way    (resv_way),
    .o_victim_valid(victim_valid),
    .o_victim_addr (victim_addr),
    .i_cmd_valid   (cmd_valid),
    .i_cmd         (cmd),
    .o_mop_valid   (mop_valid),
    .i_mop_ready   (mop_ready),
    .o_mop         (mop),
    .i_mres_valid  (mres_valid),
    .i_mres        (mres),
    .o_mrd_valid   (mrd_valid),
    .o_mrd         (mrd),
    .i_mrd_credit  (mrd_credit),
    .i_fill_valid  (fill_valid),
    .i_fill        (fill),
    .o_ret_valid   (ret_valid),
    .i_ret_ready   (ret_ready),
    .o_ret         (ret),
    .o_wb_valid    (wb_valid),
    .i_wb_ready    (wb_ready),
    .o_wb          (wb),
    .i_fwd_valid   (fwd_valid),
    .i_fwd         (fwd),
    .o_err_valid   (err_valid),
    .o_err         (err),
    .o_busy        (busy),
    .o_free        (free),
    .o_idle        (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Outputs taken by the testbench, in order
  rd_resp_t        ret_q     [       $];
  mop_t            mop_q     [       $];
  mem_rd_t         mrd_q     [       $];
  wb_entry_t       wb_q      [       $];
  err_rep_t        err_q     [       $];
  int unsigned     free_count[NUM_MSHR];
  longint unsigned cycle = 0;

  // Record every transfer
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (ret_valid && ret_ready) ret_q.push_back(ret);
      if (mop_valid && mop_ready) mop_q.push_back(mop);
      if (mrd_valid) begin
        mrd_q.push_back(mrd);
        mrd_held++;
        if (mrd_held > MRD_CREDITS) fail("memory read sent without a credit");
      end
      if (wb_valid && wb_ready) wb_q.push_back(wb);
      if (err_valid) err_q.push_back(err);
      for (int e = 0; e < NUM_MSHR; e++) begin
        if (free[e]) free_count[e]++;
      end
    end
  end

  // Offer random back-pressure on every output
  always @(negedge clk) begin
    mop_ready <= ($urandom % 100) < ready_pct;
    ret_ready <= ($urandom % 100) < ready_pct;
    wb_ready  <= ($urandom % 100) < ready_pct;
  end

  // The memory port's read queue frees an entry at random and returns its credit
  always @(posedge clk) begin
    mrd_credit <= 1'b0;
    if (!rst_n) begin
      mrd_held = 0;
    end else if (mrd_held != 0 && !mrd_hold && ($urandom % 100) < ready_pct) begin
      mrd_held--;
      mrd_credit <= 1'b1;
    end
  end

  // Test bookkeeping
  string       test_name;
  int unsigned test_errors;
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;

  function automatic void fail(input string msg);
    test_errors++;
    $display("[%0d] ERROR %s: %s", cycle, test_name, msg);
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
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

  function automatic word_flags_t covered_words(input line_mask_t mask);
    word_flags_t words;
    for (int w = 0; w < WORDS_PER_LINE; w++) words[w] = &mask[w*8+:8];
    return words;
  endfunction

  // Reset the file and clear the records
  task automatic reset_dut();
    @(negedge clk);
    rst_n      = 1'b0;
    cmd_valid  = 1'b0;
    cmd        = '0;
    mres_valid = 1'b0;
    mres       = '0;
    fill_valid = 1'b0;
    fill       = '0;
    fwd_valid  = 1'b0;
    fwd        = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ret_q.delete();
    mop_q.delete();
    mrd_q.delete();
    wb_q.delete();
    err_q.delete();
    clear_free_counts();
    @(negedge clk);
  endtask

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = 0;
    $display("[%0d] mshr: test %s", cycle, name);
    reset_dut();
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      tests_passed++;
      $display("[%0d] mshr: test %s passed", cycle, test_name);
    end else begin
      tests_failed++;
      $display("[%0d] mshr: test %s FAILED (%0d errors)", cycle, test_name, test_errors);
    end
  endtask

  // Drive one P3 command for one cycle
  task automatic send_cmd(input mshr_cmd_t command);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd       = command;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd       = '0;
  endtask

  // Allocate an entry for a read or a write and return its index
  task automatic alloc(input req_kind_e kind, input line_addr_t line, input logic probing,
                       input logic read_now, input line_mask_t mask, input line_data_t data,
                       input logic [ROB_W-1:0] slot, output mshr_idx_t index);
    mshr_cmd_t   command;
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (!alloc_ready && waited < WAIT_LIMIT) begin
      waited++;
      @(negedge clk);
    end
    if (!alloc_ready) fail("no entry offered");
    index            = alloc_idx;
    command          = '0;
    command.cmd      = MCMD_ALLOC;
    command.idx      = index;
    command.kind     = kind;
    command.addr     = line;
    command.part     = 3'd2;
    command.noalloc  = kind == REQ_WRITE_NA;
    command.probing  = probing;
    command.read_now = read_now;
    command.port     = 3'd1;
    command.tag      = slot;
    command.wmask    = mask;
    command.wdata    = data;
    cmd_valid        = 1'b1;
    cmd              = command;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd       = '0;
  endtask

  // Send a command that names an entry only
  task automatic entry_cmd(input mshr_cmd_e kind, input mshr_idx_t index, input line_addr_t line);
    mshr_cmd_t command;
    command      = '0;
    command.cmd  = kind;
    command.idx  = index;
    command.addr = line;
    send_cmd(command);
  endtask

  // Merge a read target or written bytes once the entry takes them
  task automatic merge(input logic write, input mshr_idx_t index, input line_addr_t line,
                       input line_mask_t mask, input line_data_t data,
                       input logic [ROB_W-1:0] slot);
    mshr_cmd_t   command;
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (!(write ? wr_mergeable[index] : rd_mergeable[index]) && waited < WAIT_LIMIT) begin
      waited++;
      @(negedge clk);
    end
    if (!(write ? wr_mergeable[index] : rd_mergeable[index])) fail("entry never mergeable");
    command       = '0;
    command.cmd   = write ? MCMD_MERGE_WR : MCMD_MERGE_RD;
    command.idx   = index;
    command.kind  = write ? REQ_WRITE : REQ_READ;
    command.addr  = line;
    command.port  = 3'd2;
    command.tag   = slot;
    command.wmask = write ? mask : '0;
    command.wdata = data;
    cmd_valid     = 1'b1;
    cmd           = command;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd       = '0;
  endtask

  // Return one fill beat
  task automatic send_fill(input mshr_idx_t index, input logic beat, input logic error,
                           input half_data_t data);
    @(negedge clk);
    fill_valid = 1'b1;
    fill.idx   = index;
    fill.beat  = beat;
    fill.err   = error;
    fill.data  = data;
    @(negedge clk);
    fill_valid = 1'b0;
  endtask

  // Forward both halves of a victim, some cycles after its announcement
  task automatic send_fwd(input mshr_idx_t index, input logic dirty, input word_flags_t poison,
                          input line_data_t data);
    repeat (3) @(negedge clk);
    for (int h = 0; h < 2; h++) begin
      fwd_valid  = 1'b1;
      fwd.idx    = index;
      fwd.half   = h[0];
      fwd.dirty  = dirty;
      fwd.poison = poison[h*4+:4];
      fwd.data   = data[h*HALF_W+:HALF_W];
      @(negedge clk);
    end
    fwd_valid = 1'b0;
  endtask

  // Answer a pass
  task automatic send_mres(input mres_kind_e kind, input mshr_idx_t index, input way_t way,
                           input victim_info_t victim);
    @(negedge clk);
    mres_valid        = 1'b1;
    mres              = '0;
    mres.kind         = kind;
    mres.idx          = index;
    mres.way          = way;
    mres.victim_valid = victim.valid;
    mres.victim_addr  = {16'h0BAD, victim.src_set, 9'h0};
    mres.victim       = victim;
    @(negedge clk);
    mres_valid = 1'b0;
  endtask

  // Wait for transfers
  task automatic wait_mrd(output mem_rd_t read);
    int unsigned waited;
    waited = 0;
    while (mrd_q.size() == 0 && waited < WAIT_LIMIT) begin
      waited++;
      @(negedge clk);
    end
    if (mrd_q.size() == 0) begin
      fail("no memory read");
      read = '0;
    end else begin
      read = mrd_q.pop_front();
    end
  endtask

  task automatic wait_mop(output mop_t pass);
    int unsigned waited;
    waited = 0;
    while (mop_q.size() == 0 && waited < WAIT_LIMIT) begin
      waited++;
      @(negedge clk);
    end
    if (mop_q.size() == 0) begin
      fail("no pass");
      pass = '0;
    end else begin
      pass = mop_q.pop_front();
    end
  endtask

  task automatic wait_wb(output wb_entry_t line);
    int unsigned waited;
    waited = 0;
    while (wb_q.size() == 0 && waited < WAIT_LIMIT) begin
      waited++;
      @(negedge clk);
    end
    if (wb_q.size() == 0) begin
      fail("no write-back");
      line = '0;
    end else begin
      line = wb_q.pop_front();
    end
  endtask

  // Expect both halves of one answer, in order
  task automatic expect_answer(input port_t port, input logic [ROB_W-1:0] slot,
                               input line_data_t data, input logic error);
    int unsigned waited;
    rd_resp_t    half;
    for (int h = 0; h < 2; h++) begin
      waited = 0;
      while (ret_q.size() == 0 && waited < WAIT_LIMIT) begin
        waited++;
        @(negedge clk);
      end
      if (ret_q.size() == 0) begin
        fail($sformatf("no half %0d for slot %0d", h, slot));
        return;
      end
      half = ret_q.pop_front();
      if (half.port != port || half.slot != slot || half.half != h[0]) begin
        fail($sformatf(
             "half to port %0d slot %0d half %0d, expected port %0d slot %0d half %0d",
             half.port,
             half.slot,
             half.half,
             port,
             slot,
             h
             ));
      end
      if (half.err != (error ? 2'b11 : 2'b00)) begin
        fail($sformatf("half %0d error %b, expected %b", h, half.err, error ? 2'b11 : 2'b00));
      end
      if (half.data != (error ? '0 : data[h*HALF_W+:HALF_W])) begin
        fail($sformatf("half %0d data differs", h));
      end
    end
  endtask

  // Expect a pass of one kind for an entry
  task automatic expect_pass(input mop_kind_e kind, input mshr_idx_t index, input line_addr_t line,
                             output mop_t pass);
    wait_mop(pass);
    if (pass.kind != kind || pass.idx != index || pass.addr != line) begin
      fail($sformatf(
           "pass kind %0d entry %0d line %h, expected kind %0d entry %0d line %h",
           pass.kind,
           pass.idx,
           pass.addr,
           kind,
           index,
           line
           ));
    end
  endtask

  // Let some cycles pass and check that nothing was sent
  task automatic expect_quiet(input string what);
    repeat (QUIET_CYCLES) @(negedge clk);
    if (ret_q.size() != 0) fail($sformatf("%s: unexpected answer", what));
    if (mop_q.size() != 0) fail($sformatf("%s: unexpected pass", what));
    if (mrd_q.size() != 0) fail($sformatf("%s: unexpected memory read", what));
    if (wb_q.size() != 0) fail($sformatf("%s: unexpected write-back", what));
  endtask

  function automatic void clear_free_counts();
    for (int e = 0; e < NUM_MSHR; e++) free_count[e] = 0;
  endfunction

  // Wait until the entry is free and check it was freed once, with nothing left over
  task automatic expect_freed(input mshr_idx_t index);
    int unsigned waited;
    waited = 0;
    while (busy[index] && waited < WAIT_LIMIT) begin
      waited++;
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    if (busy[index]) fail($sformatf("entry %0d not freed", index));
    if (free_count[index] != 1) begin
      fail($sformatf("entry %0d freed %0d times", index, free_count[index]));
    end
    if (ret_q.size() != 0) fail("answer left over");
    if (mop_q.size() != 0) fail("pass left over");
    if (mrd_q.size() != 0) fail("memory read left over");
    if (wb_q.size() != 0) fail("write-back left over");
    if (!idle) fail("file not idle");
  endtask

  // Run a select and an install that succeed, and check the install's line
  task automatic select_install(input mshr_idx_t index, input line_addr_t line,
                                input line_data_t data, input logic dirty,
                                input word_flags_t poison);
    mop_t         pass;
    victim_info_t victim;
    victim = '{valid: 1'b1, retained: 1'b1, src_set: 9'h1A5, part: 3'd6};
    expect_pass(MOP_SELECT, index, line, pass);
    send_mres(MRES_SELECTED, index, 4'd9, victim);
    expect_pass(MOP_INSTALL, index, line, pass);
    if (pass.way != 4'd9) fail($sformatf("install way %0d, expected 9", pass.way));
    if (pass.victim != victim) fail("install does not carry the victim of its select");
    if (pass.data != data) fail("install data differs");
    if (pass.dirty != dirty) fail($sformatf("install dirty %0d, expected %0d", pass.dirty, dirty));
    if (pass.poison != poison) begin
      fail($sformatf("install poison %b, expected %b", pass.poison, poison));
    end
    send_mres(MRES_INSTALLED, index, 4'd9, victim);
  endtask

  // Return a whole fill
  task automatic send_line(input mshr_idx_t index, input line_data_t data, input logic error0,
                           input logic error1);
    send_fill(index, 1'b0, error0, data[0+:HALF_W]);
    send_fill(index, 1'b1, error1, data[HALF_W+:HALF_W]);
  endtask

  // Tests

  // An ordinary read miss with a merged read and write, a retried select and a rejected install
  task automatic test_miss_merge();
    mshr_idx_t    index;
    mem_rd_t      read;
    mop_t         pass;
    line_addr_t   line;
    line_data_t   memory;
    line_data_t   written;
    line_mask_t   mask;
    line_data_t   result;
    victim_info_t victim;
    begin_test("miss_merge");
    line    = 34'h1_2345_6789;
    memory  = random_line();
    written = random_line();
    mask    = {16'h00F0, 32'h0, 16'hFFFF};
    result  = merge_bytes(memory, written, mask);
    victim  = '{valid: 1'b0, retained: 1'b0, src_set: '0, part: '0};
    alloc(REQ_READ, line, 1'b0, 1'b0, '0, '0, 6'd5, index);
    wait_mrd(read);
    if (read.idx != index || read.addr != line) fail("memory read names the wrong entry or line");
    merge(1'b1, index, line, mask, written, 6'd0);
    merge(1'b0, index, line, '0, '0, 6'd7);
    send_line(index, memory, 1'b0, 1'b0);
    expect_answer(3'd1, 6'd5, result, 1'b0);
    expect_answer(3'd2, 6'd7, result, 1'b0);
    expect_pass(MOP_SELECT, index, line, pass);
    send_mres(MRES_RETRY, index, '0, victim);
    expect_pass(MOP_SELECT, index, line, pass);
    send_mres(MRES_SELECTED, index, 4'd3, victim);
    expect_pass(MOP_INSTALL, index, line, pass);
    if (pass.data != result || !pass.dirty || pass.way != 4'd3) fail("first install differs");
    send_mres(MRES_REJECTED, index, 4'd3, victim);
    select_install(index, line, result, 1'b1, '0);
    expect_freed(index);
    end_test();
  endtask

  // Serial probing that ends in a probe hit: no memory read, no answer, freed at once
  task automatic test_probe_hit_serial();
    mshr_idx_t  index;
    line_addr_t line;
    begin_test("probe_hit_serial");
    line = 34'h0_0ABC_0011;
    alloc(REQ_READ, line, 1'b1, 1'b0, '0, '0, 6'd9, index);
    @(negedge clk);
    if (!valid[index]) fail("probing entry not in the hazard CAM");
    if (rd_mergeable[index] || wr_mergeable[index]) fail("probing entry is mergeable");
    expect_quiet("probing");
    if (!valid[index]) fail("probing entry left the hazard CAM");
    entry_cmd(MCMD_PROBE_HIT, index, line);
    if (valid[index]) fail("entry still in the hazard CAM after the probe hit");
    expect_quiet("after probe hit");
    expect_freed(index);
    end_test();
  endtask

  // Serial probing that misses: the read is issued only then, and the entry becomes mergeable
  task automatic test_probe_miss_serial();
    mshr_idx_t  index;
    mem_rd_t    read;
    line_addr_t line;
    line_data_t memory;
    begin_test("probe_miss_serial");
    line   = 34'h2_0000_1234;
    memory = random_line();
    alloc(REQ_READ, line, 1'b1, 1'b0, '0, '0, 6'd11, index);
    expect_quiet("probing");
    entry_cmd(MCMD_PROBE_MISS, index, line);
    wait_mrd(read);
    if (read.idx != index || read.addr != line) fail("memory read names the wrong entry or line");
    merge(1'b0, index, line, '0, '0, 6'd12);
    send_line(index, memory, 1'b0, 1'b0);
    expect_answer(3'd1, 6'd11, memory, 1'b0);
    expect_answer(3'd2, 6'd12, memory, 1'b0);
    select_install(index, line, memory, 1'b0, '0);
    expect_freed(index);
    end_test();
  endtask

  // Parallel probing that hits: the entry leaves the CAM, waits for its fill and drops it
  task automatic test_probe_hit_parallel();
    mshr_idx_t  index;
    mem_rd_t    read;
    line_addr_t line;
    begin_test("probe_hit_parallel");
    line = 34'h3_1111_0042;
    alloc(REQ_READ, line, 1'b1, 1'b1, '0, '0, 6'd3, index);
    wait_mrd(read);
    if (read.idx != index) fail("memory read names the wrong entry");
    entry_cmd(MCMD_PROBE_HIT, index, line);
    if (valid[index]) fail("entry still in the hazard CAM after the probe hit");
    repeat (20) @(negedge clk);
    if (!busy[index]) fail("entry freed with its read out");
    if (alloc_ready && alloc_idx == index) fail("entry offered with its read out");
    send_line(index, random_line(), 1'b0, 1'b0);
    expect_quiet("after the discarded fill");
    expect_freed(index);
    end_test();
  endtask

  // A write allocated while probing: acknowledged already, so the entry only waits
  task automatic test_probe_write();
    mshr_idx_t  index;
    mshr_idx_t  other;
    mem_rd_t    read;
    wb_entry_t  line_out;
    line_addr_t line;
    line_data_t written;
    line_data_t memory;
    line_mask_t mask;
    begin_test("probe_write");
    line    = 34'h0_7777_0100;
    written = random_line();
    memory  = random_line();
    mask    = {32'h0, 32'h0000_FF00};
    alloc(REQ_WRITE, line, 1'b1, 1'b0, mask, written, '0, index);
    expect_quiet("probing write");
    entry_cmd(MCMD_PROBE_HIT, index, line);
    expect_freed(index);

    // Miss after probing: the write merges with the fill
    clear_free_counts();
    alloc(REQ_WRITE, line, 1'b1, 1'b0, mask, written, '0, other);
    expect_quiet("probing write");
    entry_cmd(MCMD_PROBE_MISS, other, line);
    wait_mrd(read);
    send_line(other, memory, 1'b0, 1'b0);
    select_install(other, line, merge_bytes(memory, written, mask), 1'b1, '0);
    expect_freed(other);

    // A no-allocate write that misses its probes goes to the write-back buffer
    clear_free_counts();
    alloc(REQ_WRITE_NA, line + 1, 1'b1, 1'b0, mask, written, '0, index);
    expect_quiet("probing no-allocate write");
    entry_cmd(MCMD_PROBE_MISS, index, line + 1);
    wait_wb(line_out);
    if (line_out.addr != line + 1 || line_out.mask != mask) fail("write-back line or mask");
    if (merge_bytes('0, line_out.data, mask) != merge_bytes('0, written, mask)) begin
      fail("write-back data differs");
    end
    expect_freed(index);
    end_test();
  endtask

  // A victim forwarded into a probing write that has no read out
  task automatic test_fwd_no_read();
    mshr_idx_t   index;
    line_addr_t  line;
    line_data_t  written;
    line_data_t  victim_data;
    line_mask_t  mask;
    word_flags_t victim_poison;
    word_flags_t expect_poison;
    begin_test("fwd_no_read");
    line          = 34'h1_4000_0077;
    written       = random_line();
    victim_data   = random_line();
    mask          = {24'h0, 4'hF, 28'h0, 8'hFF};
    victim_poison = 8'b0010_0011;
    expect_poison = victim_poison & ~covered_words(mask);
    alloc(REQ_WRITE, line, 1'b1, 1'b0, mask, written, '0, index);
    entry_cmd(MCMD_FWD, index, line);
    send_fwd(index, 1'b1, victim_poison, victim_data);
    entry_cmd(MCMD_PROBE_MISS, index, line);
    select_install(index, line, merge_bytes(victim_data, written, mask), 1'b1, expect_poison);
    expect_freed(index);
    end_test();
  endtask

  // A victim forwarded during a walk arrives clean and is answered or written back, never
  // installed
  task automatic test_fwd_walk();
    mshr_idx_t   index;
    mem_rd_t     read;
    wb_entry_t   line_out;
    mshr_cmd_t   command;
    line_addr_t  line;
    line_data_t  written;
    line_data_t  victim_data;
    line_mask_t  mask;
    word_flags_t victim_poison;
    begin_test("fwd_walk");
    line        = 34'h1_2345_0042;
    victim_data = random_line();
    alloc(REQ_READ, line, 1'b1, 1'b1, '0, '0, 6'd50, index);
    wait_mrd(read);
    command         = '0;
    command.cmd     = MCMD_FWD;
    command.idx     = index;
    command.addr    = line;
    command.noalloc = 1'b1;
    send_cmd(command);
    send_fwd(index, 1'b0, '0, victim_data);
    entry_cmd(MCMD_PROBE_MISS, index, line);
    send_line(index, random_line(), 1'b0, 1'b0);
    expect_answer(3'd1, 6'd50, victim_data, 1'b0);
    expect_freed(index);

    // A probing write keeps its bytes and leaves as a whole line with the victim's poison
    clear_free_counts();
    written       = random_line();
    mask          = {8'hF0, 48'h0, 8'h0F};
    victim_poison = 8'b0100_0001;
    victim_data   = random_line();
    alloc(REQ_WRITE, line, 1'b1, 1'b0, mask, written, '0, index);
    command.idx = index;
    send_cmd(command);
    send_fwd(index, 1'b0, victim_poison, victim_data);
    entry_cmd(MCMD_PROBE_MISS, index, line);
    wait_wb(line_out);
    if ((line_out.addr != line) || (line_out.mask != '1)) fail("write-back line or mask");
    if (line_out.data != merge_bytes(victim_data, written, mask)) fail("write-back data differs");
    if (line_out.poison != (victim_poison & ~covered_words(mask))) fail("write-back poison");
    expect_freed(index);
    end_test();
  endtask

  // A clean forwarded line with an uncorrectable word is answered with SLVERR on the beat
  // that holds the word and is not installed
  task automatic test_fwd_poison_clean();
    mshr_idx_t   index;
    line_addr_t  line;
    line_data_t  victim_data;
    int unsigned waited;
    rd_resp_t    half;
    begin_test("fwd_poison_clean");
    line        = 34'h0_3C3C_0101;
    victim_data = random_line();
    alloc(REQ_READ, line, 1'b1, 1'b0, '0, '0, 6'd55, index);
    entry_cmd(MCMD_FWD, index, line);
    send_fwd(index, 1'b0, 8'b0010_0000, victim_data);
    entry_cmd(MCMD_PROBE_MISS, index, line);
    for (int h = 0; h < 2; h++) begin
      waited = 0;
      while (ret_q.size() == 0 && waited < WAIT_LIMIT) begin
        waited++;
        @(negedge clk);
      end
      if (ret_q.size() == 0) begin
        fail($sformatf("no half %0d", h));
        break;
      end
      half = ret_q.pop_front();
      if ((half.slot != 6'd55) || (half.half != h[0])) fail("answer to the wrong target");
      if (half.err != ((h == 1) ? 2'b01 : 2'b00)) begin
        fail($sformatf("half %0d error %b", h, half.err));
      end
      if ((half.err == 2'b00) && (half.data != victim_data[h*HALF_W+:HALF_W])) begin
        fail($sformatf("half %0d data differs", h));
      end
    end
    expect_freed(index);
    end_test();
  endtask

  // A victim forwarded while the read is out: the fill is waited for and dropped
  task automatic test_fwd_read_out();
    mshr_idx_t  index;
    mem_rd_t    read;
    line_addr_t line;
    line_data_t victim_data;
    line_data_t written;
    begin_test("fwd_read_out");
    line        = 34'h0_5555_0003;
    victim_data = random_line();
    alloc(REQ_READ, line, 1'b1, 1'b1, '0, '0, 6'd21, index);
    wait_mrd(read);
    entry_cmd(MCMD_FWD, index, line);
    send_fwd(index, 1'b0, '0, victim_data);
    entry_cmd(MCMD_PROBE_MISS, index, line);
    expect_quiet("waiting for the fill to discard");
    if (!valid[index]) fail("entry left the hazard CAM");
    send_line(index, random_line(), 1'b0, 1'b0);
    expect_answer(3'd1, 6'd21, victim_data, 1'b0);
    select_install(index, line, victim_data, 1'b0, '0);
    expect_freed(index);

    // Forward into an ordinary miss whose first beat arrived in error, with a write merged
    // before. The forwarded line replaces the memory data and its error.
    written = random_line();
    clear_free_counts();
    alloc(REQ_READ, line, 1'b0, 1'b0, '0, '0, 6'd22, index);
    wait_mrd(read);
    merge(1'b1, index, line, 64'hFF, written, '0);
    send_fill(index, 1'b0, 1'b1, random_line() [0+:HALF_W]);
    entry_cmd(MCMD_FWD, index, line);
    victim_data = random_line();
    send_fwd(index, 1'b1, '0, victim_data);
    send_fill(index, 1'b1, 1'b0, random_line() [0+:HALF_W]);
    expect_answer(3'd1, 6'd22, merge_bytes(victim_data, written, 64'hFF), 1'b0);
    select_install(index, line, merge_bytes(victim_data, written, 64'hFF), 1'b1, '0);
    repeat (4) @(negedge clk);
    if (err_q.size() != 1) begin
      fail($sformatf("%0d error reports for the dropped fill, expected 1", err_q.size()));
    end
    expect_freed(index);
    end_test();
  endtask

  // A victim forwarded before the entry's read could leave: the read is never issued. The
  // blockers' reads take every credit of the memory port's read queue first.
  task automatic test_fwd_read_held();
    mshr_idx_t  blocker;
    mshr_idx_t  filler      [MRD_CREDITS-1];
    mshr_idx_t  index;
    mem_rd_t    read;
    line_addr_t line;
    line_data_t victim_data;
    begin_test("fwd_read_held");
    line        = 34'h2_AAAA_0155;
    victim_data = random_line();
    mrd_hold    = 1'b1;
    alloc(REQ_READ, line + 64, 1'b0, 1'b0, '0, '0, 6'd40, blocker);
    for (int f = 0; f < MRD_CREDITS - 1; f++) begin
      alloc(REQ_READ, line + 64 * (f + 2), 1'b0, 1'b0, '0, '0, 6'(50 + f), filler[f]);
    end
    alloc(REQ_READ, line, 1'b1, 1'b1, '0, '0, 6'd41, index);
    entry_cmd(MCMD_FWD, index, line);
    send_fwd(index, 1'b1, '0, victim_data);
    entry_cmd(MCMD_PROBE_MISS, index, line);
    expect_answer(3'd1, 6'd41, victim_data, 1'b0);
    select_install(index, line, victim_data, 1'b1, '0);
    repeat (10) @(negedge clk);
    if (busy[index] || free_count[index] != 1) fail("forwarded entry not freed once");
    mrd_hold = 1'b0;
    wait_mrd(read);
    if (read.idx != blocker) fail("memory read for the forwarded entry");
    for (int f = 0; f < MRD_CREDITS - 1; f++) begin
      wait_mrd(read);
      if (read.idx != filler[f]) fail("memory read for the forwarded entry");
    end
    repeat (QUIET_CYCLES) @(negedge clk);
    if (mrd_q.size() != 0) fail("second memory read");
    send_line(blocker, victim_data, 1'b0, 1'b0);
    expect_answer(3'd1, 6'd40, victim_data, 1'b0);
    select_install(blocker, line + 64, victim_data, 1'b0, '0);
    for (int f = 0; f < MRD_CREDITS - 1; f++) begin
      send_line(filler[f], victim_data, 1'b0, 1'b0);
      expect_answer(3'd1, 6'(50 + f), victim_data, 1'b0);
      select_install(filler[f], line + 64 * (f + 2), victim_data, 1'b0, '0);
    end
    free_count[index] = 0;
    expect_freed(blocker);
    end_test();
  endtask

  // A fill with an error: error answers, one report, merged bytes written back
  task automatic test_fill_error();
    mshr_idx_t  index;
    mem_rd_t    read;
    wb_entry_t  line_out;
    line_addr_t line;
    line_data_t written;
    line_mask_t mask;
    begin_test("fill_error");
    line    = 34'h3_0F0F_01FE;
    written = random_line();
    mask    = {8'h0F, 56'h0};
    alloc(REQ_READ, line, 1'b0, 1'b0, '0, '0, 6'd30, index);
    wait_mrd(read);
    merge(1'b1, index, line, mask, written, '0);
    send_line(index, random_line(), 1'b0, 1'b1);
    expect_answer(3'd1, 6'd30, '0, 1'b1);
    wait_wb(line_out);
    if (line_out.addr != line || line_out.mask != mask) fail("write-back line or mask");
    if (merge_bytes('0, line_out.data, mask) != merge_bytes('0, written, mask)) begin
      fail("write-back data differs");
    end
    expect_freed(index);
    if (err_q.size() != 1) begin
      fail($sformatf("%0d error reports, expected 1", err_q.size()));
    end else begin
      err_rep_t report;
      report = err_q.pop_front();
      if (report.kind != ERR_MEM_READ || report.addr != line || report.set != line[SET_W-1:0] ||
          report.way != '0 || report.slice != '0 || report.syndrome != 8'd2) begin
        fail("error report fields");
      end
    end

    // A clean line with both beats in error: one report, no write-back
    clear_free_counts();
    alloc(REQ_READ, line, 1'b0, 1'b0, '0, '0, 6'd31, index);
    wait_mrd(read);
    send_line(index, random_line(), 1'b1, 1'b1);
    expect_answer(3'd1, 6'd31, '0, 1'b1);
    expect_freed(index);
    if (err_q.size() != 1) fail($sformatf("%0d error reports, expected 1", err_q.size()));
    end_test();
  endtask

  // Send the last fill beat and a merge in one cycle, the last in which the entry is
  // mergeable. Commands and beats both reach the entries a cycle later, so the two meet there.
  task automatic last_beat_merge(input mshr_idx_t index, input logic error, input half_data_t data,
                                 input mshr_cmd_t command);
    @(negedge clk);
    if (!(command.cmd == MCMD_MERGE_WR ? wr_mergeable[index] : rd_mergeable[index])) begin
      fail("entry not mergeable in the cycle of its last beat");
    end
    fill_valid = 1'b1;
    fill.idx   = index;
    fill.beat  = 1'b1;
    fill.err   = error;
    fill.data  = data;
    cmd_valid  = 1'b1;
    cmd        = command;
    @(negedge clk);
    fill_valid = 1'b0;
    cmd_valid  = 1'b0;
    cmd        = '0;
    if (wr_mergeable[index] || rd_mergeable[index]) begin
      fail("entry still mergeable in the cycle its line completes");
    end
  endtask

  // Merges in the cycle the line completes
  task automatic test_last_beat_merge();
    mshr_idx_t  index;
    mem_rd_t    read;
    wb_entry_t  line_out;
    mshr_cmd_t  command;
    line_addr_t line;
    line_data_t memory;
    line_data_t written;
    line_mask_t mask;
    begin_test("last_beat_merge");
    line    = 34'h1_0101_0033;
    memory  = random_line();
    written = random_line();
    mask    = {32'hFFFF_0000, 32'h0};

    // A write merged as the failed fill completes still reaches memory
    alloc(REQ_READ, line, 1'b0, 1'b0, '0, '0, 6'd50, index);
    wait_mrd(read);
    send_fill(index, 1'b0, 1'b1, memory[0+:HALF_W]);
    command       = '0;
    command.cmd   = MCMD_MERGE_WR;
    command.idx   = index;
    command.kind  = REQ_WRITE;
    command.addr  = line;
    command.wmask = mask;
    command.wdata = written;
    last_beat_merge(index, 1'b0, memory[HALF_W+:HALF_W], command);
    expect_answer(3'd1, 6'd50, '0, 1'b1);
    wait_wb(line_out);
    if (line_out.addr != line || line_out.mask != mask) fail("write-back line or mask");
    if (merge_bytes('0, line_out.data, mask) != merge_bytes('0, written, mask)) begin
      fail("write-back data differs");
    end
    expect_freed(index);

    // A read merged into a write's entry as its fill completes is answered
    clear_free_counts();
    err_q.delete();
    alloc(REQ_WRITE, line, 1'b0, 1'b0, mask, written, '0, index);
    wait_mrd(read);
    send_fill(index, 1'b0, 1'b0, memory[0+:HALF_W]);
    command      = '0;
    command.cmd  = MCMD_MERGE_RD;
    command.idx  = index;
    command.kind = REQ_READ;
    command.addr = line;
    command.port = 3'd2;
    command.tag  = 6'd51;
    last_beat_merge(index, 1'b0, memory[HALF_W+:HALF_W], command);
    expect_answer(3'd2, 6'd51, merge_bytes(memory, written, mask), 1'b0);
    select_install(index, line, merge_bytes(memory, written, mask), 1'b1, '0);
    expect_freed(index);
    end_test();
  endtask

  // Many misses at once, fills in reverse order
  task automatic test_many_misses();
    mshr_idx_t  index [NUM_MSHR];
    mem_rd_t    read;
    line_data_t memory[NUM_MSHR];
    mshr_idx_t  by_idx[NUM_MSHR];
    begin_test("many_misses");
    for (int i = 0; i < NUM_MSHR; i++) begin
      memory[i] = random_line();
      alloc(REQ_READ, 34'h100 + 34'(i * 3), 1'b0, 1'b0, '0, '0, 6'(i), index[i]);
      by_idx[index[i]] = mshr_idx_t'(i);
    end
    @(negedge clk);
    if (alloc_ready) fail("entry offered with every entry busy");
    for (int i = 0; i < NUM_MSHR; i++) begin
      wait_mrd(read);
    end
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      send_fill(index[i], 1'b0, 1'b0, memory[i][0+:HALF_W]);
    end
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      send_fill(index[i], 1'b1, 1'b0, memory[i][HALF_W+:HALF_W]);
    end

    // Answer every select with no way, so each clean line is dropped
    for (int i = 0; i < NUM_MSHR; i++) begin
      mop_t pass;
      wait_mop(pass);
      if (pass.kind != MOP_SELECT) fail("expected a select");
      send_mres(MRES_NO_WAY, pass.idx, '0, '0);
    end
    for (int i = 0; i < NUM_MSHR; i++) begin
      rd_resp_t    half;
      int unsigned waited;
      for (int h = 0; h < 2; h++) begin
        waited = 0;
        while (ret_q.size() == 0 && waited < WAIT_LIMIT) begin
          waited++;
          @(negedge clk);
        end
        if (ret_q.size() == 0) begin
          fail("answer missing");
          break;
        end
        half = ret_q.pop_front();
        if (half.half != h[0] || half.err != '0 ||
            half.data != memory[half.slot][h*HALF_W+:HALF_W]) begin
          fail($sformatf("answer for slot %0d half %0d differs", half.slot, h));
        end
      end
    end
    repeat (20) @(negedge clk);
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (busy[e]) fail($sformatf("entry %0d still busy", e));
    end
    if (!idle) fail("file not idle");
    end_test();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    void'($urandom(seed));
    rst_n      = 1'b0;
    cmd_valid  = 1'b0;
    mres_valid = 1'b0;
    fill_valid = 1'b0;
    fwd_valid  = 1'b0;
    $display("mshr: seed %0d, ready %0d%%", seed, ready_pct);

    test_miss_merge();
    test_probe_hit_serial();
    test_probe_miss_serial();
    test_probe_hit_parallel();
    test_probe_write();
    test_fwd_no_read();
    test_fwd_read_out();
    test_fwd_read_held();
    test_fwd_walk();
    test_fwd_poison_clean();
    test_fill_error();
    test_last_beat_merge();
    test_many_misses();

    $display("mshr: seed %0d: %0d passed, %0d failed", seed, tests_passed, tests_failed);
    $finish;
  end

endmodule
