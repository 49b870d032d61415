// Slice arbiter and initialization walk

module pt_slice_arb
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Sources, highest priority first
  input logic i_inval_valid,
  input set_t i_inval_set,
  input way_t i_inval_way,
  input logic i_inval_was_valid,

  input  logic i_mop_valid,
  output logic o_mop_ready,
  input  mop_t i_mop,

  input  logic                     i_replay_valid,
  input  logic      [REPLAY_W-1:0] i_replay_idx,
  input  line_req_t                i_replay_req,
  output logic                     o_replay_issue,

  input  logic      i_req_valid,
  output logic      o_req_ready,
  input  line_req_t i_req,

  // Credits and interlocks
  input logic [      REPLAY_W:0] i_replay_count,
  input logic [             1:0] i_new_in_flight,
  input logic [RETURN_CNT_W-1:0] i_return_free,
  input logic [  WACK_CNT_W-1:0] i_wack_free,
  input logic                    i_p1_valid,
  input set_t                    i_p1_set,
  input logic                    i_p2_valid,
  input set_t                    i_p2_set,

  // Granted pass into P1
  output logic  o_valid,
  output pass_t o_pass,
  output logic  o_return_reserve,
  output logic  o_wack_reserve,

  output logic o_init_done
);

  localparam int unsigned NUM_SOURCES = 5;
  localparam int unsigned SRC_INVAL = 0;
  localparam int unsigned SRC_MOP = 1;
  localparam int unsigned SRC_INIT = 2;
  localparam int unsigned SRC_REPLAY = 3;
  localparam int unsigned SRC_NEW = 4;
  localparam int unsigned INIT_DRAIN = 3;

  logic  [  NUM_BANKS-1:0][BUSY_W-1:0] bank_busy_r;
  logic  [     BUSY_W-1:0]             return_busy_r;
  logic  [        SET_W:0]             init_count_r;
  logic  [            1:0]             init_drain_r;
  logic                                init_done_r;
  logic                                init_active;

  pass_t [NUM_SOURCES-1:0]             cand;
  logic  [NUM_SOURCES-1:0]             cand_valid;
  logic  [NUM_SOURCES-1:0]             cand_free;
  logic  [NUM_SOURCES-1:0]             cand_ok;
  logic  [NUM_SOURCES-1:0][BANK_W-1:0] cand_bank;
  set_t  [NUM_SOURCES-1:0]             cand_set;
  logic  [NUM_SOURCES-1:0]             set_in_flight;
  logic                                mop_wait;
  logic                                hold_bank;
  logic                                hold_return;
  logic  [NUM_SOURCES-1:0][BUSY_W-1:0] cand_busy;
  logic  [NUM_SOURCES-1:0]             grant;
  logic  [     BUSY_W-1:0]             grant_busy;
  logic                                grant_bank;
  logic                                grant_return;

  // Build a request pass
  function automatic pass_t req_pass(input line_req_t req, input logic from_replay,
                                     input logic [REPLAY_W-1:0] idx);
    pass_t pass;
    pass             = '0;
    pass.kind        = PASS_REQ;
    pass.addr        = req.addr;
    pass.req_kind    = req.kind;
    pass.part        = req.part;
    pass.port        = req.port;
    pass.tag         = req.tag;
    pass.from_replay = from_replay;
    pass.replay_idx  = idx;
    pass.wmask       = req.wmask;
    pass.data        = req.wdata;
    return pass;
  endfunction

  // Bank cycles a pass may take from its command cycle
  function automatic logic [BUSY_W-1:0] pass_busy(input pass_kind_e kind, input req_kind_e req_kind,
                                                  input logic full_line);
    logic [BUSY_W-1:0] busy;
    busy = '0;
    unique case (kind)
      PASS_REQ: begin
        if (req_kind == REQ_READ) begin
          busy = BUSY_W'(DATA_RD_BUSY);
        end else if (is_write(req_kind)) begin
          busy = full_line ? BUSY_W'(DATA_WR_BUSY) : BUSY_W'(DATA_RMW_BUSY);
        end
      end
      PASS_SELECT:  busy = BUSY_W'(DATA_RD_BUSY);
      PASS_INSTALL: busy = BUSY_W'(DATA_WR_BUSY);
      default:      busy = '0;
    endcase
    return busy;
  endfunction

  // Passes that may read the data array hold the return path
  function automatic logic pass_reads(input pass_kind_e kind, input req_kind_e req_kind);
    return (kind == PASS_SELECT) || (kind == PASS_REQ && req_kind == REQ_READ);
  endfunction

  // Find candidates whose set is in P1 or P2
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      set_in_flight[s] = (i_p1_valid && i_p1_set == cand_set[s]) ||
          (i_p2_valid && i_p2_set == cand_set[s]);
    end
  end

  // Check a candidate's bank, return path, queue credits and set interlock
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      cand_busy[s] = pass_busy(cand[s].kind, cand[s].req_kind, &cand[s].wmask);
      cand_bank[s] = addr_bank(cand[s].addr);
      cand_set[s]  = addr_set(cand[s].addr);
      cand_free[s] = cand_valid[s];
      if (cand_busy[s] != '0 && bank_busy_r[cand_bank[s]] != '0) cand_free[s] = 1'b0;
      if (pass_reads(cand[s].kind, cand[s].req_kind) && return_busy_r != '0) cand_free[s] = 1'b0;
      if (cand[s].kind == PASS_REQ && cand[s].req_kind == REQ_READ &&
          i_return_free < RETURN_CNT_W'(2)) begin
        cand_free[s] = 1'b0;
      end
      if (cand[s].kind == PASS_REQ && is_write(cand[s].req_kind) && i_wack_free == '0) begin
        cand_free[s] = 1'b0;
      end
      // Hold a select pass while a pass on its set is in P1 or P2, so that no state write
      // reaches its set between its state read and its victim choice
      if (cand[s].kind == PASS_SELECT && set_in_flight[s]) cand_free[s] = 1'b0;
    end
  end

  // Keep the bank and the return path of a waiting MSHR pass from lower sources. A select
  // needs both at once, and lower sources taking one at a time can starve it for good while
  // every MSHR waits for its select. The hold comes from registered inputs only.
  assign mop_wait    = cand_valid[SRC_MOP] && !cand_free[SRC_MOP];
  assign hold_bank   = mop_wait && cand_busy[SRC_MOP] != '0;
  assign hold_return = mop_wait && pass_reads(cand[SRC_MOP].kind, cand[SRC_MOP].req_kind);

  // Apply the hold to lower sources
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      cand_ok[s] = cand_free[s];
      if (s > SRC_MOP) begin
        if (hold_bank && cand_busy[s] != '0 && cand_bank[s] == cand_bank[SRC_MOP]) begin
          cand_ok[s] = 1'b0;
        end
        if (hold_return && pass_reads(cand[s].kind, cand[s].req_kind)) cand_ok[s] = 1'b0;
      end
    end
  end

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

  assign o_init_done = init_done_r;

  // Candidates
  always_comb begin
    cand = '0;
    cand_valid = '0;

    cand[SRC_INVAL].kind = PASS_INVAL;
    cand[SRC_INVAL].addr = LINE_ADDR_W'(i_inval_set);
    cand[SRC_INVAL].way = i_inval_way;
    cand[SRC_INVAL].was_valid = i_inval_was_valid;
    cand_valid[SRC_INVAL] = i_inval_valid;

    cand[SRC_MOP].kind = (i_mop.kind == MOP_INSTALL) ? PASS_INSTALL : PASS_SELECT;
    cand[SRC_MOP].addr = i_mop.addr;
    cand[SRC_MOP].part = i_mop.part;
    cand[SRC_MOP].mshr = i_mop.idx;
    cand[SRC_MOP].way = i_mop.way;
    cand[SRC_MOP].dirty = i_mop.dirty;
    cand[SRC_MOP].poison = i_mop.poison;
    cand[SRC_MOP].wmask = '1;
    cand[SRC_MOP].data = i_mop.data;
    cand_valid[SRC_MOP] = i_mop_valid;

    cand[SRC_INIT].kind = PASS_INIT;
    cand[SRC_INIT].addr = LINE_ADDR_W'(init_count_r[SET_W-1:0]);
    cand_valid[SRC_INIT] = init_active;

    cand[SRC_REPLAY] = req_pass(i_replay_req, 1'b1, i_replay_idx);
    cand_valid[SRC_REPLAY] = i_replay_valid && init_done_r;

    cand[SRC_NEW] = req_pass(i_req, 1'b0, '0);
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

  always_comb begin
    o_pass = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (grant[s]) o_pass = cand[s];
    end
  end

  assign o_valid        = |grant;
  assign o_mop_ready    = grant[SRC_MOP];
  assign o_replay_issue = grant[SRC_REPLAY];
  assign o_req_ready    = grant[SRC_NEW];

  always_comb begin
    grant_busy = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (grant[s]) grant_busy = cand_busy[s];
    end
  end

  assign grant_bank       = o_valid && (grant_busy != '0);
  assign grant_return     = o_valid && pass_reads(o_pass.kind, o_pass.req_kind);
  assign o_return_reserve = o_valid && o_pass.kind == PASS_REQ && o_pass.req_kind == REQ_READ;
  assign o_wack_reserve   = o_valid && o_pass.kind == PASS_REQ && is_write(o_pass.req_kind);

  // Bank and return-path reservations, counted from P0 because every data command leaves
  // exactly three cycles later at P3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r   <= '0;
      return_busy_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (grant_bank && addr_bank(o_pass.addr) == BANK_W'(b)) begin
          bank_busy_r[b] <= grant_busy - 1'b1;
        end else if (bank_busy_r[b] != '0) begin
          bank_busy_r[b] <= bank_busy_r[b] - 1'b1;
        end
      end
      if (grant_return) begin
        return_busy_r <= BUSY_W'(DATA_RD_BUSY - 1);
      end else if (return_busy_r != '0) begin
        return_busy_r <= return_busy_r - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // One grant a cycle
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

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
      !init_done_r |-> !(grant[SRC_REPLAY] || grant[SRC_NEW]));

  // A waiting MSHR pass is granted within a few cycles, since lower sources keep off its
  // bank and return path
  a_mop_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mop_valid |-> ##[0:15] o_mop_ready);

  // An invalidation is taken at once, which closes its race with installs
  a_inval_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inval_valid |-> grant[SRC_INVAL]);
`endif

endmodule
