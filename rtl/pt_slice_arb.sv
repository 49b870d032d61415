// Slice arbiter and initialization walk

module pt_slice_arb
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Sources, highest priority first
  input logic         i_inval_valid,
  input set_t         i_inval_set,
  input way_t         i_inval_way,
  input victim_info_t i_inval_meta,

  input  logic i_mop_valid,
  output logic o_mop_ready,
  input  mop_t i_mop,

  input  logic       i_retq_valid,
  output logic       o_retq_ready,
  // The pointer slot of a queued line is not needed by its passes
  /* verilator lint_off UNUSEDSIGNAL */
  input  retq_pass_t i_retq,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic                     i_probe_valid,
  output logic                     o_probe_ready,
  input  pass_t                    i_probe,
  input  pass_need_t               i_probe_need,
  input  logic                     i_probe_queued,
  input  pass_need_t               i_queued_need,
  input  logic                     i_queued_first,
  input  logic       [PROBE_W-1:0] i_queued_idx,
  input  logic                     i_probe_direct,
  input  pass_need_t               i_direct_need,
  input  logic                     i_probe_take,
  input  logic       [PROBE_W-1:0] i_probe_take_idx,

  input  logic     i_wop_valid,
  output logic     o_wop_ready,
  input  walk_op_t i_wop,

  input  logic                      i_replay_valid,
  input  logic       [REPLAY_W-1:0] i_replay_idx,
  input  line_req_t                 i_replay_req,
  input  pass_need_t                i_replay_need,
  output logic                      o_replay_issue,

  input  logic      i_req_valid,
  output logic      o_req_ready,
  input  line_req_t i_req,

  // Credits and interlocks
  input logic [REPLAY_W:0] i_replay_count,
  input logic [       1:0] i_new_in_flight,
  input logic              i_return_room,
  input logic              i_read_hold,
  input logic              i_wack_room,
  input logic              i_wbb_hold_credit,
  input logic              i_p1_valid,
  input set_t              i_p1_set,
  input logic              i_p2_valid,
  input set_t              i_p2_set,

  // Granted pass into P1
  output logic  o_valid,
  output pass_t o_pass,
  output logic  o_return_reserve,
  output logic  o_wack_reserve,
  output logic  o_wbb_hold,

  output logic o_init_done
);

  localparam int unsigned NUM_SOURCES = 8;
  localparam int unsigned SRC_INVAL = 0;
  localparam int unsigned SRC_MOP = 1;
  localparam int unsigned SRC_RETQ = 2;
  localparam int unsigned SRC_PROBE = 3;
  localparam int unsigned SRC_WALK = 4;
  localparam int unsigned SRC_INIT = 5;
  localparam int unsigned SRC_REPLAY = 6;
  localparam int unsigned SRC_NEW = 7;
  // Sources whose waiting passes keep their bank and the return path from lower sources
  localparam logic [NUM_SOURCES-1:0] HOLDERS = 8'b0001_1110;
  localparam int unsigned INIT_DRAIN = 3;
  // Views of the probe source: the direct offer of a push, and the queued offer
  localparam int unsigned VIEWS = 2;
  localparam int unsigned VIEW_DIRECT = 0;
  localparam int unsigned VIEW_QUEUED = 1;

  logic       [  NUM_BANKS-1:0][     BUSY_W-1:0] bank_busy_r;
  logic       [  NUM_BANKS-1:0]                  bank_probe_r;
  logic       [  NUM_BANKS-1:0][    PROBE_W-1:0] bank_probe_idx_r;
  logic       [     BUSY_W-1:0]                  return_busy_r;
  logic                                          return_probe_r;
  logic       [    PROBE_W-1:0]                  return_probe_idx_r;
  logic       [        SET_W:0]                  init_count_r;
  logic       [            1:0]                  init_drain_r;
  logic                                          init_done_r;
  (* keep *)logic                                          init_done_out_r;
  logic                                          init_active;

  pass_t      [NUM_SOURCES-1:0]                  cand;
  logic       [NUM_SOURCES-1:0]                  cand_valid;
  pass_need_t [NUM_SOURCES-1:0]                  need;
  logic       [NUM_SOURCES-1:0]                  uses_bank;
  logic       [NUM_SOURCES-1:0][     BUSY_W-1:0] busy_left;
  logic       [NUM_SOURCES-1:0][  NUM_BANKS-1:0] bank_hit;
  logic                                          return_credit;
  logic       [NUM_SOURCES-1:0]                  cand_clear;
  logic       [NUM_SOURCES-1:0]                  cand_free;
  logic       [NUM_SOURCES-1:0]                  cand_ok;
  logic       [NUM_SOURCES-1:0]                  set_in_flight;
  logic       [NUM_SOURCES-1:0]                  cand_wait;
  logic       [      VIEWS-1:0][NUM_SOURCES-1:0] view_clear;
  logic       [      VIEWS-1:0][NUM_SOURCES-1:0] view_free;
  logic       [      VIEWS-1:0][NUM_SOURCES-1:0] view_wait;
  logic       [      VIEWS-1:0][NUM_SOURCES-1:0] view_ok;
  logic       [NUM_SOURCES-1:0]                  grant;
  logic       [  NUM_BANKS-1:0]                  bank_take;
  logic       [     BUSY_W-1:0]                  grant_busy_left;
  logic                                          grant_return;
  logic                                          grant_probe;

  // Build a request pass
  function automatic pass_t req_pass(input line_req_t req, input logic from_replay,
                                     input logic [REPLAY_W-1:0] idx);
    pass_t pass;
    pass             = '0;
    pass.kind        = PASS_REQ;
    pass.set         = addr_set(req.addr);
    pass.sct_set     = addr_set(req.addr);
    pass.addr        = req.addr;
    pass.req_kind    = req.kind;
    pass.part        = req.part;
    pass.port        = req.port;
    pass.tag         = req.tag;
    pass.not_ready   = req.not_ready;
    pass.from_replay = from_replay;
    pass.replay_idx  = idx;
    pass.wmask       = req.wmask;
    pass.data        = req.wdata;
    return pass;
  endfunction

  // Resources of each candidate. The replay queue registers those of its candidate.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      need[s] = (s == SRC_REPLAY) ?
          i_replay_need : (s == SRC_PROBE) ? i_probe_need : pass_need(cand[s]);
      uses_bank[s] = need[s].busy != '0;
      busy_left[s] = need[s].busy - 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_hit[s][b] = uses_bank[s] && need[s].bank == BANK_W'(b);
      end
    end
  end

  // Find candidates whose set is in P1 or P2
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      set_in_flight[s] = (i_p1_valid && i_p1_set == cand[s].set) ||
          (i_p2_valid && i_p2_set == cand[s].set);
    end
  end

  // Stop reads and read probes while the walker's poisoned-line slots have no room
  assign return_credit = i_return_room && !i_read_hold;

  // Check a candidate's bank, return path, queue credits and set interlock. A probe may take
  // a bank or the return path that a probe of its own request holds, because at most one
  // probe of a request uses the data array.
  // The checks are made twice, once with the probe source as the direct offer of a push and
  // once as the queued offer, both from their own flops and flags, and the copy of the queued
  // offer's valid flop selects. The select would otherwise lead the bank lookups of the probe
  // and the bank compares of every lower source.
  always_comb begin
    for (int v = 0; v < VIEWS; v++) begin
      pass_need_t [NUM_SOURCES-1:0] view_need;
      logic       [NUM_SOURCES-1:0] view_valid;
      logic       [NUM_SOURCES-1:0] view_uses_bank;
      view_need             = need;
      view_valid            = cand_valid;
      view_need[SRC_PROBE]  = (v == VIEW_QUEUED) ? i_queued_need : i_direct_need;
      view_valid[SRC_PROBE] = (v == VIEW_QUEUED) || i_probe_direct;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        view_uses_bank[s] = view_need[s].busy != '0;
      end

      for (int s = 0; s < NUM_SOURCES; s++) begin
        logic own_bank;
        logic own_return;
        logic others_free;
        own_bank = s == SRC_PROBE && v == VIEW_QUEUED && !i_queued_first &&
            bank_probe_r[view_need[s].bank] &&
            bank_probe_idx_r[view_need[s].bank] == i_queued_idx;
        own_return = s == SRC_PROBE && v == VIEW_QUEUED && !i_queued_first &&
            return_probe_r && return_probe_idx_r == i_queued_idx;
        others_free = view_valid[s];
        if (view_uses_bank[s] && bank_busy_r[view_need[s].bank] != '0 && !own_bank) begin
          others_free = 1'b0;
        end
        if (view_need[s].reads && return_busy_r != '0 && !own_return) others_free = 1'b0;
        if (view_need[s].wack && !i_wack_room) others_free = 1'b0;
        if (view_need[s].wbb && !i_wbb_hold_credit) others_free = 1'b0;
        // Hold a select pass while a pass on its set is in P1 or P2, so that no state write
        // reaches its set between its state read and its victim choice
        if (cand[s].kind == PASS_SELECT && set_in_flight[s]) others_free = 1'b0;

        // Check the return-queue room, and the read hold for the grant alone
        view_clear[v][s] = others_free && !(view_need[s].slots && !i_return_room);
        view_free[v][s]  = others_free && !(view_need[s].slots && !return_credit);
      end

      // Keep the bank and the return path of a waiting internal pass from lower sources. A
      // select needs both at once, and lower sources taking one at a time can starve it for
      // good while every MSHR waits for its select. The hold comes from registered inputs
      // only. A probe stopped by the read hold alone keeps nothing, because the slots that
      // would end the hold may wait for a walker operation that needs its bank or return path.
      for (int s = 0; s < NUM_SOURCES; s++) begin
        view_wait[v][s] = HOLDERS[s] && view_valid[s] && !view_clear[v][s];
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        view_ok[v][s] = view_free[v][s];
        for (int h = 0; h < s; h++) begin
          if (view_wait[v][h] && view_uses_bank[h] && view_uses_bank[s] &&
              view_need[s].bank == view_need[h].bank) begin
            view_ok[v][s] = 1'b0;
          end
          if (view_wait[v][h] && view_need[h].reads && view_need[s].reads) view_ok[v][s] = 1'b0;
        end
      end
    end
  end

  // Select the view of the offer that the probe queue makes
  assign cand_clear  = i_probe_queued ? view_clear[VIEW_QUEUED] : view_clear[VIEW_DIRECT];
  assign cand_free   = i_probe_queued ? view_free[VIEW_QUEUED] : view_free[VIEW_DIRECT];
  assign cand_wait   = i_probe_queued ? view_wait[VIEW_QUEUED] : view_wait[VIEW_DIRECT];
  assign cand_ok     = i_probe_queued ? view_ok[VIEW_QUEUED] : view_ok[VIEW_DIRECT];

  // Initialization walk
  assign init_active = !init_count_r[SET_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_drain_r <= '0;
      init_done_r  <= 1'b0;
    end else begin
      if (init_active) init_count_r <= init_count_r + 1'b1;
      if (!init_active && !init_done_r) begin
        init_drain_r <= init_drain_r + 1'b1;
        if (init_drain_r == 2'(INIT_DRAIN - 1)) init_done_r <= 1'b1;
      end
    end
  end

  // Drive the pin from a copy, so the flop that gates the candidates stays apart from it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_out_r <= 1'b0;
    end else if (!init_active && !init_done_r && init_drain_r == 2'(INIT_DRAIN - 1)) begin
      init_done_out_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_out_r;

  // Candidates
  always_comb begin
    cand = '0;
    cand_valid = '0;

    cand[SRC_INVAL].kind = PASS_INVAL;
    cand[SRC_INVAL].set = i_inval_set;
    cand[SRC_INVAL].addr = LINE_ADDR_W'(i_inval_set);
    cand[SRC_INVAL].way = i_inval_way;
    cand[SRC_INVAL].victim = i_inval_meta;
    cand[SRC_INVAL].sct_set = i_inval_meta.src_set;
    cand_valid[SRC_INVAL] = i_inval_valid;

    cand[SRC_MOP].kind = (i_mop.kind == MOP_INSTALL) ? PASS_INSTALL : PASS_SELECT;
    cand[SRC_MOP].set = addr_set(i_mop.addr);
    cand[SRC_MOP].addr = i_mop.addr;
    cand[SRC_MOP].part = i_mop.part;
    cand[SRC_MOP].mshr = i_mop.idx;
    cand[SRC_MOP].way = i_mop.way;
    cand[SRC_MOP].dirty = i_mop.dirty;
    cand[SRC_MOP].victim = i_mop.victim;
    cand[SRC_MOP].sct_set = (i_mop.kind == MOP_INSTALL) ? i_mop.victim.src_set :
        addr_set(i_mop.addr);
    cand[SRC_MOP].poison = i_mop.poison;
    cand[SRC_MOP].wmask = '1;
    cand[SRC_MOP].data = i_mop.data;
    cand_valid[SRC_MOP] = i_mop_valid;

    cand[SRC_RETQ].kind = (i_retq.kind == MOP_INSTALL) ? PASS_INSTALL : PASS_SELECT;
    cand[SRC_RETQ].retq = 1'b1;
    cand[SRC_RETQ].set = i_retq.dest;
    cand[SRC_RETQ].addr = i_retq.addr;
    cand[SRC_RETQ].part = i_retq.part;
    cand[SRC_RETQ].mshr = MSHR_W'(i_retq.idx);
    cand[SRC_RETQ].way = i_retq.way;
    cand[SRC_RETQ].dirty = i_retq.dirty;
    cand[SRC_RETQ].victim = i_retq.victim;
    cand[SRC_RETQ].sct_set = (i_retq.kind == MOP_INSTALL) ? i_retq.victim.src_set : i_retq.src_set;
    cand[SRC_RETQ].poison = i_retq.poison;
    cand[SRC_RETQ].wmask = '1;
    cand[SRC_RETQ].data = i_retq.data;
    cand_valid[SRC_RETQ] = i_retq_valid;

    cand[SRC_PROBE] = i_probe;
    cand_valid[SRC_PROBE] = i_probe_valid;

    cand[SRC_WALK].kind = PASS_WALK;
    cand[SRC_WALK].wop = i_wop.kind;
    cand[SRC_WALK].hold = i_wop.hold;
    cand[SRC_WALK].set = i_wop.set;
    cand[SRC_WALK].way = i_wop.way;
    cand[SRC_WALK].addr = i_wop.addr;
    cand[SRC_WALK].part = i_wop.part;
    cand[SRC_WALK].writeback = i_wop.writeback;
    cand[SRC_WALK].victim = i_wop.entry;
    cand[SRC_WALK].sct_set = (i_wop.kind == WOP_INVAL) ? i_wop.entry.src_set : i_wop.set;
    cand[SRC_WALK].wmask = '1;
    cand_valid[SRC_WALK] = i_wop_valid && init_done_r;

    cand[SRC_INIT].kind = PASS_INIT;
    cand[SRC_INIT].set = init_count_r[SET_W-1:0];
    cand[SRC_INIT].sct_set = init_count_r[SET_W-1:0];
    cand[SRC_INIT].addr = LINE_ADDR_W'(init_count_r[SET_W-1:0]);
    cand_valid[SRC_INIT] = init_active;

    cand[SRC_REPLAY] = req_pass(i_replay_req, 1'b1, i_replay_idx);
    cand_valid[SRC_REPLAY] = i_replay_valid && init_done_r;

    // The last candidate is the pass when none may go, so it is kept known while idle
    cand[SRC_NEW] = i_req_valid ? req_pass(i_req, 1'b0, '0) : '0;
    cand_valid[SRC_NEW]       = i_req_valid && init_done_r &&
        (i_replay_count + (REPLAY_W + 1)'(i_new_in_flight) <
         (REPLAY_W + 1)'(REPLAY_DEPTH));
  end

  // Grant the first candidate whose resources are free
  always_comb begin
    grant = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (cand_ok[s] && grant == '0) grant[s] = 1'b1;
    end
  end

  // Take the pass of the first candidate that may go. The selects are the candidates' own
  // checks, not the one-hot grant, so the wide multiplexer into P1 does not load the grant
  // that the reservations and the sources' ready signals use.
  always_comb begin
    pass_t [3:0] pair;
    pass_t [1:0] quad;
    for (int i = 0; i < 4; i++) pair[i] = cand_ok[2*i] ? cand[2*i] : cand[2*i+1];
    for (int i = 0; i < 2; i++) quad[i] = (|cand_ok[4*i+:2]) ? pair[2*i] : pair[2*i+1];
    o_pass = (|cand_ok[3:0]) ? quad[0] : quad[1];
  end

  // Take the granted resources straight from the grant and the candidates
  always_comb begin
    grant_busy_left = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      grant_busy_left = grant_busy_left | (grant[s] ? busy_left[s] : '0);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_take[b] = 1'b0;
      for (int s = 0; s < NUM_SOURCES; s++) bank_take[b] |= grant[s] && bank_hit[s][b];
    end
    grant_return     = 1'b0;
    o_return_reserve = 1'b0;
    o_wack_reserve   = 1'b0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      grant_return |= grant[s] && need[s].reads;
      o_return_reserve |= grant[s] && need[s].slots;
      o_wack_reserve |= grant[s] && need[s].wack;
    end
  end

  assign o_valid        = |grant;
  assign o_mop_ready    = grant[SRC_MOP];
  assign o_retq_ready   = grant[SRC_RETQ];
  assign o_probe_ready  = grant[SRC_PROBE];
  assign o_wop_ready    = grant[SRC_WALK];
  assign o_replay_issue = grant[SRC_REPLAY];
  assign o_req_ready    = grant[SRC_NEW];
  assign grant_probe    = grant[SRC_PROBE];
  assign o_wbb_hold     = grant[SRC_WALK] && need[SRC_WALK].wbb;

  // Bank and return-path reservations, counted from P0 because every data command leaves
  // exactly four cycles later, one register after P3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r    <= '0;
      bank_probe_r   <= '0;
      return_busy_r  <= '0;
      return_probe_r <= 1'b0;
    end else begin
      // A probe-queue entry taken by a new request drops what its earlier occupant held
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_probe_take && bank_probe_idx_r[b] == i_probe_take_idx) bank_probe_r[b] <= 1'b0;
        if (bank_take[b]) begin
          bank_busy_r[b]  <= grant_busy_left;
          bank_probe_r[b] <= grant_probe;
        end else if (bank_busy_r[b] != '0) begin
          bank_busy_r[b] <= bank_busy_r[b] - 1'b1;
        end
      end
      if (i_probe_take && return_probe_idx_r == i_probe_take_idx) return_probe_r <= 1'b0;
      if (grant_return) begin
        return_busy_r  <= BUSY_W'(DATA_RD_BUSY - 1);
        return_probe_r <= grant_probe;
      end else if (return_busy_r != '0) begin
        return_busy_r <= return_busy_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_take[b]) bank_probe_idx_r[b] <= i_probe.probe_idx;
    end
    if (grant_return) return_probe_idx_r <= i_probe.probe_idx;
  end

`ifndef SYNTHESIS
  // The pin's copy of init-done follows the arbiter's own
  a_init_done_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_out_r == init_done_r);

  // One grant a cycle, whose pass goes to P1. The pass is compared with its unknown bits,
  // because a select pass carries no data.
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  for (genvar g = 0; g < NUM_SOURCES; g++) begin : g_grant_check
    a_granted_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[g] |-> o_pass === cand[g]);
  end

  // Request held until taken
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid && !o_req_ready) |=> (i_req_valid && $stable(
      i_req
  )));

  // MSHR pass held until taken
  a_mop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mop_valid && !o_mop_ready) |=> (i_mop_valid && $stable(
      i_mop
  )));

  // Nothing enters before the walk ends except the walk and MSHR passes
  a_init_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !(grant[SRC_REPLAY] || grant[SRC_NEW] || grant[SRC_WALK]));

  // A waiting MSHR pass is granted within a few cycles, since lower sources keep off its
  // bank and return path. The wait is counted, because the simulator of the top-level
  // suite does not check a ##[0:N] delay.
  localparam int unsigned MOP_WAIT_MAX = 15;

  logic [4:0] mop_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mop_wait_r <= '0;
    end else if (i_mop_valid && !o_mop_ready) begin
      mop_wait_r <= mop_wait_r + 1'b1;
    end else begin
      mop_wait_r <= '0;
    end
  end

  a_mop_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mop_wait_r <= 5'(MOP_WAIT_MAX));

  // A reserved bank was free, or held by a probe of the same request
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_bank_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_take[b] |-> (bank_busy_r[b] == '0) ||
        (grant_probe && !i_probe.probe_first && bank_probe_r[b] &&
         bank_probe_idx_r[b] == i_probe.probe_idx));
  end

  // Return-queue and write-ack slots are reserved only against their credits
  a_return_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_return_reserve |-> i_return_room);
  a_wack_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wack_reserve |-> i_wack_room);

  // The replay candidate's registered resources are those of its pass
  a_replay_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay_valid |-> i_replay_need == pass_need(
      cand[SRC_REPLAY]
  ));

  // No read or read probe is granted under the read hold
  a_read_hold_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_hold |-> !o_return_reserve);

  // A pass stopped only by the read hold keeps no bank or return path from lower sources, so
  // a lower candidate whose own resources are free is refused only for a pass stopped otherwise
  for (genvar g = 0; g < NUM_SOURCES; g++) begin : g_hold_check
    a_read_hold_keeps_nothing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_clear[g] |-> !cand_wait[g]);

    a_refused_by_waiter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cand_free[g] && !cand_ok[g] |-> (cand_wait & ((NUM_SOURCES'(1) << g) - 1'b1)) != '0);
  end

  // The selected view is the offer on the probe port, with the resources of its pass
  a_probe_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_probe_queued ? 1'b1 : i_probe_direct) == i_probe_valid &&
      (!i_probe_valid || (i_probe_queued ? i_queued_need : i_direct_need) ==
       i_probe_need) &&
      (!(i_probe_valid && i_probe_queued) || (i_queued_first == i_probe.probe_first &&
       i_queued_idx == i_probe.probe_idx)) &&
      (!(i_probe_valid && !i_probe_queued) || i_probe.probe_first));

  // An invalidation is taken at once, which closes its race with installs
  a_inval_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inval_valid |-> grant[SRC_INVAL]);
`endif

endmodule
