// Slice decision stage P3

module pt_slice_ctrl
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  // Decisions use the enable and the policy only
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic i_mem_ready,

  // Pass in P3
  input logic       i_valid,
  input stage3_t    i_p3,
  input logic       i_victim_valid,
  input line_addr_t i_victim_addr,

  // MSHR view
  input logic      [NUM_MSHR-1:0] i_mshr_valid,
  input logic      [NUM_MSHR-1:0] i_rd_mergeable,
  input logic      [NUM_MSHR-1:0] i_wr_mergeable,
  input logic                     i_alloc_ready,
  input mshr_idx_t                i_alloc_idx,

  // WBB room for a dirty victim
  input logic i_wbb_credit,

  // MSHR commands and pass outcomes
  output logic      o_cmd_valid,
  output mshr_cmd_t o_cmd,
  output logic      o_mres_valid,
  output mres_t     o_mres,

  // Data array command
  output logic       o_dop_valid,
  output dop_t       o_dop,
  output logic       o_victim_read,
  output line_addr_t o_victim_addr,

  // State write
  output logic       o_state_write,
  output set_state_t o_state_wdata,

  // Write acks and queue credits
  output logic    o_wack_valid,
  output wr_ack_t o_wack,
  output logic    o_wack_release,
  output logic    o_return_release,

  // Replay queue
  output logic                     o_replay_push,
  output line_req_t                o_replay_req,
  output logic                     o_replay_requeue,
  output logic                     o_replay_done,
  output logic      [REPLAY_W-1:0] o_replay_idx,

  output logic o_empty
);

  pass_t                          pass;
  set_t                           set;
  logic                           req;
  logic                           access;
  logic                           write;
  logic                           full_line;
  logic                           mshr_ok;
  logic                           older;
  logic                           older_replayed;
  logic                           hazard;
  logic                           serve_hit;
  logic                           miss;
  logic                           merge_rd;
  logic                           merge_wr;
  logic                           no_mshr;
  logic                           err_write;
  logic                           mem_err;
  logic                           alloc;
  logic                           replay;
  logic                           replayed_d1_r;
  logic                           replayed_d2_r;

  logic                           select;
  logic                           install;
  logic                           need_wb;
  logic                           retry;
  logic                           selected;

  logic                           dop_valid;
  dop_t                           dop;

  logic                           repl_hit;
  way_t                           repl_way;
  repl_state_t                    repl_updated;

  logic                           line_inc;
  logic                           line_dec;
  logic        [LINE_COUNT_W-1:0] line_count_r;

  assign pass = i_p3.pass;
  assign set = addr_set(pass.addr);

  // Only a miss inside the live CAR window can reach the slice while memory is not ready
  // and must be answered with an error. Other requests were accepted while memory was
  // ready and wait for it in the memory port.
  assign mem_err = !i_mem_ready && i_p3.in_car;

  // Requests: hazards first, then hit, merge, allocate
  assign req = i_valid && pass.kind == PASS_REQ;
  assign access = is_access(pass.req_kind);
  assign write = is_write(pass.req_kind);
  assign full_line = &pass.wmask;
  assign mshr_ok = i_p3.mshr_hit && i_p3.mshr_live && i_mshr_valid[i_p3.mshr_idx];
  assign older = i_p3.older_p2 || i_p3.older_p3;

  // Requests to one line keep their order: follow an older pass of the line that replayed
  assign older_replayed = (i_p3.older_p2 && replayed_d1_r) || (i_p3.older_p3 && replayed_d2_r);

  assign hazard = !access || i_p3.victim_hit || i_p3.wbb_hit || i_p3.replay_hit ||
      older_replayed || (i_p3.mshr_hit && !mshr_ok);

  // A hit needs no MSHR for its line; a line being installed has one until it is freed
  assign serve_hit = req && !hazard && i_p3.hit && !i_p3.mshr_hit;

  // An older pass of the line may register an MSHR this cycle, so a miss behind it replays
  assign miss = req && !hazard && !i_p3.hit && !older;
  assign merge_rd = miss && mshr_ok && !write && i_rd_mergeable[i_p3.mshr_idx];
  assign merge_wr = miss && mshr_ok && write && i_wr_mergeable[i_p3.mshr_idx];
  assign no_mshr = miss && !i_p3.mshr_hit;
  assign err_write = no_mshr && write && mem_err;
  assign alloc = no_mshr && !err_write && i_alloc_ready;
  assign replay = req && !(serve_hit || merge_rd || merge_wr || err_write || alloc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replayed_d1_r <= 1'b0;
      replayed_d2_r <= 1'b0;
    end else begin
      replayed_d1_r <= replay;
      replayed_d2_r <= replayed_d1_r;
    end
  end

  // Select and install passes
  assign select   = i_valid && pass.kind == PASS_SELECT;
  assign install  = i_valid && pass.kind == PASS_INSTALL;
  assign need_wb  = i_p3.victim_found && i_victim_valid && i_p3.state.dirty[i_p3.victim_way];
  assign retry    = need_wb && !i_wbb_credit;
  assign selected = select && i_p3.victim_found && !retry;

  // MSHR command
  always_comb begin
    o_cmd_valid   = alloc || merge_rd || merge_wr;
    o_cmd         = '0;
    o_cmd.cmd     = alloc ? MCMD_ALLOC : (merge_rd ? MCMD_MERGE_RD : MCMD_MERGE_WR);
    o_cmd.idx     = alloc ? i_alloc_idx : i_p3.mshr_idx;
    o_cmd.kind    = pass.req_kind;
    o_cmd.addr    = pass.addr;
    o_cmd.part    = pass.part;
    o_cmd.noalloc = !i_cfg.enable || pass.req_kind == REQ_WRITE_NA || i_p3.part_empty;
    o_cmd.mem_err = mem_err;
    o_cmd.port    = pass.port;
    o_cmd.tag     = pass.tag;
    o_cmd.wmask   = pass.wmask;
    o_cmd.wdata   = pass.data;
  end

  // Pass outcome
  always_comb begin
    o_mres_valid        = select || install;
    o_mres              = '0;
    o_mres.idx          = pass.mshr;
    o_mres.way          = select ? i_p3.victim_way : pass.way;
    o_mres.victim_valid = selected && i_victim_valid;
    o_mres.victim_addr  = i_victim_addr;
    if (install) begin
      o_mres.kind = i_p3.install_ok ? MRES_INSTALLED : MRES_REJECTED;
    end else if (!i_p3.victim_found) begin
      o_mres.kind = MRES_NO_WAY;
    end else if (retry) begin
      o_mres.kind = MRES_RETRY;
    end else begin
      o_mres.kind = MRES_SELECTED;
    end
  end

  // Data command: read hit, write hit, victim read-out or install
  always_comb begin
    dop_valid = 1'b0;
    dop       = '0;
    dop.set   = set;
    dop.addr  = pass.addr;
    dop.port  = pass.port;
    dop.slot  = pass.tag;
    dop.wmask = pass.wmask;
    dop.wdata = pass.data;
    if (serve_hit) begin
      dop_valid = 1'b1;
      dop.way   = i_p3.hit_way;
      dop.dst   = DDST_RESP;
      if (!write) begin
        dop.kind = DOP_READ;
      end else begin
        dop.kind = full_line ? DOP_WRITE : DOP_WRITE_PARTIAL;
      end
    end else if (selected && need_wb) begin
      dop_valid = 1'b1;
      dop.kind  = DOP_READ;
      dop.way   = i_p3.victim_way;
      dop.dst   = DDST_VICTIM;
    end else if (install && i_p3.install_ok) begin
      dop_valid  = 1'b1;
      dop.kind   = DOP_WRITE;
      dop.way    = pass.way;
      dop.dst    = DDST_RESP;
      dop.poison = pass.poison;
    end
  end

  // Register the command, because the data array drives its macros from it in the same
  // cycle. Every command leaves one cycle after P3, so bank times counted from P0 still hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dop_valid <= 1'b0;
    end else begin
      o_dop_valid <= dop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dop_valid) o_dop <= dop;
  end

  assign o_victim_read = selected && need_wb;
  assign o_victim_addr = i_victim_addr;

  // State write: replacement update, dirty bits, init and invalidation
  assign repl_hit      = pass.kind == PASS_REQ;
  assign repl_way      = install ? pass.way : i_p3.hit_way;

  pt_repl_update u_repl_update (
    .i_plru (i_cfg.policy_plru),
    .i_hit  (repl_hit),
    .i_way  (repl_way),
    .i_state(i_p3.state.repl),
    .o_state(repl_updated)
  );

  always_comb begin
    o_state_write = 1'b0;
    o_state_wdata = i_p3.state;
    if (serve_hit) begin
      o_state_write      = 1'b1;
      o_state_wdata.repl = repl_updated;
      if (write) o_state_wdata.dirty[i_p3.hit_way] = 1'b1;
    end else if (selected) begin
      o_state_write      = 1'b1;
      o_state_wdata.repl = i_p3.victim_repl;
    end else if (install) begin
      o_state_write                 = 1'b1;
      o_state_wdata.dirty[pass.way] = i_p3.install_ok && pass.dirty;
      if (i_p3.install_ok) o_state_wdata.repl = repl_updated;
    end else if (i_valid && pass.kind == PASS_INIT) begin
      o_state_write = 1'b1;
      o_state_wdata = '0;
    end else if (i_valid && pass.kind == PASS_INVAL && i_p3.inval_done) begin
      o_state_write                 = 1'b1;
      o_state_wdata.dirty[pass.way] = 1'b0;
    end
  end

  // Write ack at commit; a miss while memory is not ready is answered with an error
  assign o_wack_valid     = req && write && (serve_hit || merge_wr || alloc || err_write);
  assign o_wack.port      = pass.port;
  assign o_wack.idx       = pass.tag[WTRK_W-1:0];
  assign o_wack.err       = err_write;
  assign o_wack_release   = req && write;

  // Reads that do not read the data array give back their return-queue slots
  assign o_return_release = req && pass.req_kind == REQ_READ && !serve_hit;

  // Replay queue
  assign o_replay_push    = replay && !pass.from_replay;
  assign o_replay_requeue = replay && pass.from_replay;
  assign o_replay_done    = req && !replay && pass.from_replay;
  assign o_replay_idx     = pass.replay_idx;

  always_comb begin
    o_replay_req       = '0;
    o_replay_req.kind  = pass.req_kind;
    o_replay_req.addr  = pass.addr;
    o_replay_req.part  = pass.part;
    o_replay_req.port  = pass.port;
    o_replay_req.tag   = pass.tag;
    o_replay_req.wmask = pass.wmask;
    o_replay_req.wdata = pass.data;
  end

  // Count valid lines: a victim leaves at its select, a line arrives at its install. The
  // invalidation of a way with a tag error counts down even when an install already owns
  // the way, because the select treated that way as invalid.
  assign line_inc = install && i_p3.install_ok;
  assign line_dec = (selected && i_victim_valid) ||
      (i_valid && pass.kind == PASS_INVAL && pass.was_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_count_r <= '0;
    end else if (i_valid && pass.kind == PASS_INIT) begin
      line_count_r <= '0;
    end else begin
      line_count_r <= line_count_r + LINE_COUNT_W'(line_inc) - LINE_COUNT_W'(line_dec);
    end
  end

  assign o_empty = line_count_r == '0;

`ifndef SYNTHESIS
  // Only line accesses reach the slice for now
  a_access_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req |-> access);

  // Merges only into a mergeable entry, allocation only into the offered one
  a_merge_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (merge_rd || merge_wr) |-> i_mshr_valid[i_p3.mshr_idx]);
  a_alloc_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> i_alloc_ready);

  // Every request has exactly one outcome
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req |-> $onehot(
      {serve_hit, merge_rd, merge_wr, err_write, alloc, replay}
  ));

  // The line count never wraps
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(line_dec && !line_inc && line_count_r == '0));
`endif

endmodule
