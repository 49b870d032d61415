// Slice decision stage P3

module pt_slice_ctrl
  import pt_pkg::*;
  import pt_slice_pkg::*;
  import pt_sc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  // Decisions use the enable, the policy and the set-cooperation fields only
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Pass in P3, and the entry of its victim way (selects) or own way (walker)
  input logic         i_valid,
  // The pressures of the pass go to the retention decision beside this module
  /* verilator lint_off UNUSEDSIGNAL */
  input stage3_t      i_p3,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic         i_victim_valid,
  input line_addr_t   i_victim_addr,
  input victim_info_t i_victim_info,
  input tag_t         i_entry_tag,

  // MSHR view
  input logic       [NUM_MSHR-1:0] i_mshr_valid,
  input line_addr_t [NUM_MSHR-1:0] i_mshr_addr,
  input logic       [NUM_MSHR-1:0] i_rd_mergeable,
  input logic       [NUM_MSHR-1:0] i_wr_mergeable,
  input logic                      i_alloc_ready,
  input mshr_idx_t                 i_alloc_idx,

  // WBB room for a dirty victim
  input logic i_wbb_credit,

  // Retention decision for the victim of the pass in P3, and the retention queue
  input  sc_decision_t              i_decision,
  input  logic                      i_retq_room,
  input  logic         [RETQ_W-1:0] i_retq_push_idx,
  output logic                      o_retq_push,
  output retq_push_t                o_retq_push_data,

  // Probe queue: room for a new request's probes, entries whose probes have hit
  input  logic                   i_probe_room,
  input  logic [PROBE_DEPTH-1:0] i_probe_hit,
  output logic                   o_probe_push,
  output logic                   o_probe_done,
  output logic                   o_probe_served,

  // MSHR commands and pass outcomes, to the MSHR file or the retention queue
  output logic      o_cmd_valid,
  output mshr_cmd_t o_cmd,
  output logic      o_mres_valid,
  output logic      o_rres_valid,
  output mres_t     o_mres,

  // Data array command
  output logic       o_dop_valid,
  output dop_t       o_dop,
  output logic       o_victim_read,
  output logic       o_victim_read_held,
  output logic       o_victim_hold_drop,
  output line_addr_t o_victim_addr,

  // State and SCT writes, pressure update
  output logic         o_state_write,
  output slice_state_t o_state_wdata,
  output logic         o_sct_write,
  output set_t         o_sct_wset,
  output sct_row_t     o_sct_wrow,
  output logic         o_upd_valid,
  output set_t         o_upd_set,
  output logic         o_upd_up,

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

  // Set-walker results
  output logic      o_wres_valid,
  output walk_res_t o_wres,

  // Counter events
  output slice_evt_t o_evt,

  output logic o_empty
);

  // Arbitration fields of the pass are not needed at P3
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t                          pass;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic                           not_ready;
  logic                           fail;
  logic                           err_write;
  logic                           allocating;
  logic                           ptr_any;
  logic                           probe_need;
  logic                           alloc;
  logic                           replay;
  logic                           replayed_d1_r;
  logic                           replayed_d2_r;

  logic                           probe;
  logic                           probe_live;
  logic                           probe_hit;
  logic                           probe_miss_last;
  logic                           probe_hit_d1_r;
  mshr_idx_t                      probe_hit_idx_r;

  logic                           select;
  logic                           install;
  logic                           drop;
  logic                           found;
  logic                           vdirty;
  logic                           vret;
  logic        [    NUM_MSHR-1:0] fwd_vec;
  line_addr_t                     retained_line;
  logic                           fwd_any;
  mshr_idx_t                      fwd_idx;
  logic                           fwd;
  logic                           fwd_go;
  logic                           retain;
  logic                           need_wb;
  logic                           retry;
  logic                           selected;

  logic                           inval;
  logic                           init;
  logic                           walk;
  logic                           walk_busy;
  logic                           walk_error;
  logic                           walk_line_wait;
  logic                           walk_inspect;
  logic                           walk_clean;
  logic                           walk_inval;
  logic                           walk_preset;
  logic                           clean_read;
  logic                           clean_retry;
  logic                           inval_read;
  way_t                           pway;
  logic                           way_valid;
  part_t                          way_part;

  logic                           dop_valid;
  dop_t                           dop;

  logic                           repl_hit;
  way_t                           repl_way;
  repl_state_t                    repl_updated;

  logic                           line_inc;
  logic                           line_dec;
  logic        [LINE_COUNT_W-1:0] line_count_r;
  logic                           line_up_r;
  logic                           line_down_r;

  assign pass = i_p3.pass;
  assign set = pass.set;
  assign pway = pass.way;
  assign way_valid = i_p3.state.valid[pway];
  assign way_part = i_p3.state.part[pway];

  // Requests: hazards first, then hit, merge, allocate
  assign req = i_valid && pass.kind == PASS_REQ;
  assign not_ready = pass.not_ready;
  assign access = is_access(pass.req_kind);
  assign write = is_write(pass.req_kind);
  assign full_line = &pass.wmask;
  assign mshr_ok = i_p3.mshr_hit && i_p3.mshr_live && i_mshr_valid[i_p3.mshr_idx];
  assign older = i_p3.older_p2 || i_p3.older_p3;

  // Requests to one line keep their order: follow an older pass of the line that replayed
  assign older_replayed = (i_p3.older_p2 && replayed_d1_r) || (i_p3.older_p3 && replayed_d2_r);

  // The MSHR term of the hazard is kept apart: it matters only with an MSHR match, so the
  // hit and allocate decisions never wait for the lookup of the matched entry
  assign hazard = !access || i_p3.victim_hit || i_p3.wbb_hit || i_p3.replay_hit ||
      i_p3.retq_hit || i_p3.hold_hit || older_replayed;

  // A hit needs no MSHR for its line; a line being installed has one until it is freed
  assign serve_hit = req && !hazard && i_p3.hit && !i_p3.mshr_hit;

  // An older pass of the line may register an MSHR this cycle, so a miss behind it replays
  assign miss = req && !hazard && !i_p3.hit && !older;
  assign merge_rd = miss && !not_ready && mshr_ok && !write && i_rd_mergeable[i_p3.mshr_idx];
  assign merge_wr = miss && !not_ready && mshr_ok && write && i_wr_mergeable[i_p3.mshr_idx];
  assign no_mshr = miss && !i_p3.mshr_hit;

  // A miss of a request accepted while memory was not ready fails without memory traffic, also
  // when an MSHR of an earlier request is fetching the line, so it never waits for memory. A
  // write is acknowledged with the error here. A read takes an MSHR that only answers it, and
  // that entry stays out of the hazard CAM, so it may sit beside the MSHR that owns the line.
  assign fail = miss && not_ready;
  assign err_write = fail && write;

  // A home miss with a valid pointer probes the retained copies, from an MSHR allocated in
  // the probing state; without room in the probe queue it replays. A failing read that meets
  // an MSHR does not probe, because the probing state would put its entry in the CAM.
  always_comb begin
    ptr_any = 1'b0;
    for (int k = 0; k < SCT_K; k++) ptr_any |= i_p3.sct[k].valid;
  end

  assign probe_need = ptr_any && !i_p3.mshr_hit;
  assign alloc = (no_mshr || fail) && !err_write && i_alloc_ready && (!probe_need || i_probe_room);
  assign replay = req && !(serve_hit || merge_rd || merge_wr || err_write || alloc);
  assign allocating = i_cfg.enable && pass.req_kind != REQ_WRITE_NA && !i_p3.part_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replayed_d1_r <= 1'b0;
      replayed_d2_r <= 1'b0;
    end else begin
      replayed_d1_r <= replay;
      replayed_d2_r <= replayed_d1_r;
    end
  end

  // Probes: a hit serves the request in place; probes after a hit of their request are
  // dropped; the last probe's miss ends the probing state
  assign probe           = i_valid && pass.kind == PASS_PROBE;
  assign probe_live      = probe && !i_probe_hit[pass.probe_idx];
  assign probe_hit       = probe_live && i_p3.hit;
  assign probe_miss_last = probe_live && !i_p3.hit && pass.probe_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_hit_d1_r <= 1'b0;
    end else begin
      probe_hit_d1_r <= probe_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    probe_hit_idx_r <= pass.mshr;
  end

  // Select passes: a retained victim whose line has a valid MSHR is forwarded into it, a
  // victim of an MSHR select may be retained, and a dirty victim otherwise needs WBB room
  assign select  = i_valid && pass.kind == PASS_SELECT;
  assign install = i_valid && pass.kind == PASS_INSTALL;
  assign vdirty  = i_p3.state.dirty[i_p3.victim_way];
  assign vret    = i_victim_info.retained;

  // Only a retained victim is forwarded, and its line is the entry's tag in its source set,
  // so the MSHR compare takes that line and skips the victim address's set multiplexer. The
  // entry that took a probe hit in the last cycle has left the CAM by now, but its valid bit
  // is dropped here as well.
  assign retained_line = {i_entry_tag, i_victim_info.src_set};

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      fwd_vec[m] = i_mshr_valid[m] && (i_mshr_addr[m] == retained_line) &&
          !(probe_hit_d1_r && probe_hit_idx_r == MSHR_W'(m));
    end
    fwd_idx = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (fwd_vec[m]) fwd_idx |= MSHR_W'(m);
    end
  end

  // Drop a clean queued line with an uncorrectable word instead of retaining it, because DRAM
  // holds a good copy. Its select finds no way and gives the pointer count back.
  assign drop = pass.retq && !pass.dirty && (|pass.poison);
  assign found = i_p3.victim_found && !drop;

  // While a walk runs, a dirty victim forwarded into an MSHR is also written back, and the
  // MSHR takes it clean and does not install it. The line may have left a set the walker has
  // not reached for a home set it has already passed.
  assign fwd_any = |fwd_vec;
  assign fwd = select && found && i_victim_valid && vret && fwd_any;
  assign retain   = select && !pass.retq && found && i_victim_valid && !vret &&
      i_decision.retain;
  assign need_wb = select && found && i_victim_valid && vdirty && (!fwd || i_cfg.noretain) &&
      !retain;
  assign retry = need_wb && !i_wbb_credit;
  assign fwd_go = fwd && !retry;
  assign selected = select && found && !retry;

  // Other passes
  assign inval = i_valid && pass.kind == PASS_INVAL;
  assign init = i_valid && pass.kind == PASS_INIT;
  assign walk = i_valid && pass.kind == PASS_WALK;
  assign walk_inspect = walk && pass.wop == WOP_INSPECT;
  assign walk_busy = walk_inspect ? i_p3.way_resv : !i_p3.inval_done;

  // An inspection of a way with a tag error answers with the error, and the walker's own
  // invalidation of the way reports it. An inspection from a poisoned-line slot waits while an
  // MSHR holds its line.
  assign walk_error = walk_inspect && i_p3.entry_err;
  assign walk_line_wait = walk_inspect && (pass.hold >= WALK_HOLD_W'(WALK_SLOTS)) && i_p3.mshr_hit;
  assign walk_clean = walk && pass.wop == WOP_CLEAN && !walk_busy;
  assign walk_inval = walk && pass.wop == WOP_INVAL && !walk_busy;
  assign walk_preset = walk && pass.wop == WOP_PRESET && !walk_busy;
  assign clean_read = walk_clean && way_valid && i_victim_valid && i_p3.state.dirty[pway];
  assign clean_retry = clean_read && !i_wbb_credit;
  assign inval_read = walk_inval && pass.writeback && way_valid && i_p3.state.dirty[pway];

  // MSHR command. The address is the pass's own line whatever the command, because the
  // entry offered for allocation takes it before the decision is known. The entry index is
  // chosen by the pass kind and the hazard CAM's MSHR match alone, which name the entry of
  // every command the pass can give, so it is ready long before the decision.
  always_comb begin
    o_cmd_valid    = 1'b0;
    o_cmd          = '0;
    o_cmd.kind     = pass.req_kind;
    o_cmd.addr     = pass.addr;
    o_cmd.part     = pass.part;
    o_cmd.port     = pass.port;
    o_cmd.tag      = pass.tag;
    o_cmd.wmask    = pass.wmask;
    o_cmd.wdata    = pass.data;
    o_cmd.noalloc  = !i_cfg.enable || pass.req_kind == REQ_WRITE_NA || i_p3.part_empty;
    if (pass.kind == PASS_SELECT) o_cmd.noalloc = i_cfg.noretain;
    o_cmd.mem_err  = not_ready;
    o_cmd.probing  = probe_need;
    o_cmd.read_now = i_cfg.probe_parallel;
    if (pass.kind == PASS_REQ) begin
      o_cmd.idx = (i_p3.mshr_hit && !not_ready) ? i_p3.mshr_idx : i_alloc_idx;
    end else if (pass.kind == PASS_PROBE) begin
      o_cmd.idx = pass.mshr;
    end else begin
      o_cmd.idx = fwd_idx;
    end
    if (alloc || merge_rd || merge_wr) begin
      o_cmd_valid = 1'b1;
      o_cmd.cmd   = alloc ? MCMD_ALLOC : (merge_rd ? MCMD_MERGE_RD : MCMD_MERGE_WR);
    end else if (probe_hit || probe_miss_last) begin
      o_cmd_valid = 1'b1;
      o_cmd.cmd   = probe_hit ? MCMD_PROBE_HIT : MCMD_PROBE_MISS;
    end else if (fwd_go) begin
      o_cmd_valid = 1'b1;
      o_cmd.cmd   = MCMD_FWD;
    end
  end

  // Pass outcome, to the MSHR file or the retention queue. The way and victim fields are
  // taken with every outcome and used only after MRES_SELECTED, so they skip the decision.
  always_comb begin
    o_mres_valid        = (select || install) && !pass.retq;
    o_rres_valid        = (select || install) && pass.retq;
    o_mres              = '0;
    o_mres.idx          = pass.mshr;
    o_mres.way          = select ? i_p3.victim_way : pass.way;
    o_mres.victim_valid = selected && i_victim_valid;
    o_mres.victim_addr  = i_victim_addr;
    o_mres.victim       = i_victim_info;
    if (install) begin
      o_mres.kind = i_p3.install_ok ? MRES_INSTALLED : MRES_REJECTED;
    end else if (!found) begin
      o_mres.kind = MRES_NO_WAY;
    end else if (retry) begin
      o_mres.kind = MRES_RETRY;
    end else begin
      o_mres.kind = MRES_SELECTED;
    end
  end

  // Retention queue push
  assign o_retq_push = retain;
  assign o_retq_push_data.addr = i_victim_addr;
  assign o_retq_push_data.src_set = set;
  assign o_retq_push_data.dest = i_decision.dest;
  assign o_retq_push_data.slot = i_decision.slot;
  assign o_retq_push_data.part = i_victim_info.part;
  assign o_retq_push_data.dirty = vdirty;

  // Probe queue
  assign o_probe_push = alloc && probe_need;
  assign o_probe_done = probe;
  assign o_probe_served = probe_hit;

  // Data command: read or write hit, probe hit, victim read-out, install, walker read-out
  // or preset. Only the valid bit waits for the decision; every field follows the pass kind,
  // which names the one command the pass can give.
  assign dop_valid = serve_hit || probe_hit || (selected && (retain || fwd || need_wb)) ||
      (install && i_p3.install_ok) || (clean_read && !clean_retry) || inval_read || walk_preset;

  always_comb begin
    dop      = '0;
    dop.set  = set;
    dop.addr = pass.addr;
    dop.port = pass.port;
    dop.slot = pass.tag;
    dop.way  = pway;
    case (pass.kind)
      PASS_REQ, PASS_PROBE: begin
        dop.way   = i_p3.hit_way;
        dop.dst   = DDST_RESP;
        dop.wmask = pass.wmask;
        dop.wdata = pass.data;
        if (!write) begin
          dop.kind = DOP_READ;
        end else begin
          dop.kind = full_line ? DOP_WRITE : DOP_WRITE_PARTIAL;
        end
      end

      PASS_SELECT: begin
        dop.kind  = DOP_READ;
        dop.way   = i_p3.victim_way;
        dop.addr  = i_victim_addr;
        dop.dirty = vdirty;
        if (retain) begin
          dop.dst  = DDST_RETQ;
          dop.slot = ROB_W'(i_retq_push_idx);
        end else if (fwd) begin
          dop.dst       = DDST_FWD;
          dop.slot      = ROB_W'(fwd_idx);
          dop.dirty     = vdirty && !i_cfg.noretain;
          dop.writeback = vdirty && i_cfg.noretain;
        end else begin
          dop.dst = DDST_VICTIM;
        end
      end

      PASS_INSTALL: begin
        dop.kind   = DOP_WRITE;
        dop.dst    = DDST_RESP;
        dop.wmask  = '1;
        dop.poison = pass.poison;
        dop.wdata  = pass.data;
      end

      PASS_WALK: begin
        if (pass.wop == WOP_PRESET) begin
          dop.kind  = DOP_WRITE;
          dop.dst   = DDST_RESP;
          dop.wmask = '1;
        end else begin
          dop.kind  = DOP_READ;
          dop.dst   = DDST_VICTIM;
          dop.dirty = 1'b1;
          if (pass.wop == WOP_CLEAN) dop.addr = i_victim_addr;
        end
      end

      default: ;
    endcase
  end

  // Register the command, because the data array drives its macros from it in the same
  // cycle. Every command leaves one cycle after P3, so bank times counted from P0 still hold.
  // The fields are loaded in every cycle, because the data array reads them only with the
  // valid bit and the decision would otherwise enable every flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dop_valid <= 1'b0;
    end else begin
      o_dop_valid <= dop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dop <= dop;
  end

  // Victim read-outs into the WBB: a select's or a clean's takes its room now, a walker
  // invalidation's took it at P0 and gives it back when it reads nothing
  assign o_victim_read      = (need_wb && i_wbb_credit) || (clean_read && !clean_retry);
  assign o_victim_read_held = inval_read;
  assign o_victim_hold_drop = walk && pass.wop == WOP_INVAL && pass.writeback && !inval_read;
  assign o_victim_addr      = (walk && pass.wop == WOP_INVAL) ? pass.addr : i_victim_addr;

  // State write: replacement update, valid bits with partitions, dirty bits, init and
  // invalidations
  assign repl_hit           = pass.kind inside {PASS_REQ, PASS_PROBE};
  assign repl_way           = (pass.kind inside {PASS_INSTALL, PASS_WALK}) ? pway : i_p3.hit_way;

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
    if (serve_hit || probe_hit) begin
      o_state_write      = 1'b1;
      o_state_wdata.repl = repl_updated;
      if (write) o_state_wdata.dirty[i_p3.hit_way] = 1'b1;
    end else if (selected) begin
      o_state_write      = 1'b1;
      o_state_wdata.repl = i_p3.victim_repl;
    end else if (install) begin
      o_state_write             = 1'b1;
      o_state_wdata.valid[pway] = i_p3.install_ok;
      o_state_wdata.part[pway]  = pass.part;
      o_state_wdata.dirty[pway] = i_p3.install_ok && pass.dirty;
      if (i_p3.install_ok) o_state_wdata.repl = repl_updated;
    end else if (init) begin
      o_state_write = 1'b1;
      o_state_wdata = '0;
    end else if ((inval && i_p3.inval_done) || walk_inval) begin
      o_state_write             = 1'b1;
      o_state_wdata.valid[pway] = 1'b0;
      o_state_wdata.dirty[pway] = 1'b0;
    end else if (clean_read && !clean_retry) begin
      o_state_write             = 1'b1;
      o_state_wdata.dirty[pway] = 1'b0;
    end else if (walk_preset) begin
      o_state_write             = 1'b1;
      o_state_wdata.valid[pway] = 1'b1;
      o_state_wdata.part[pway]  = pass.part;
      o_state_wdata.dirty[pway] = 1'b1;
      o_state_wdata.repl        = repl_updated;
    end
  end

  // SCT write: a retention creates or counts up the home row's pointer; a retention select
  // without a way gives the count back; removing a retained line counts its source row down
  always_comb begin
    o_sct_write = 1'b0;
    o_sct_wset  = pass.sct_set;
    o_sct_wrow  = i_p3.sct;
    if (retain) begin
      o_sct_write = 1'b1;
      o_sct_wrow  = sct_inc(i_p3.sct, i_decision.slot, i_decision.new_ptr, i_decision.dest);
    end else if (select && pass.retq && !found) begin
      o_sct_write = 1'b1;
      o_sct_wrow  = sct_dec(i_p3.sct, set);
    end else if (install && pass.victim.valid && pass.victim.retained) begin
      o_sct_write = 1'b1;
      o_sct_wrow  = sct_dec(i_p3.sct, set);
    end else if (((inval && i_p3.inval_done && way_valid) || walk_inval) &&
                 pass.victim.valid && pass.victim.retained) begin
      o_sct_write = 1'b1;
      o_sct_wrow  = sct_dec(i_p3.sct, set);
    end else if (init) begin
      o_sct_write = 1'b1;
      o_sct_wrow  = '0;
    end
  end

  // Pressure: a home hit of an access counts down, a home miss of an allocating access up
  assign o_upd_valid = serve_hit || ((merge_rd || merge_wr || alloc || err_write) && allocating);
  assign o_upd_set = set;
  assign o_upd_up = !serve_hit;

  // Write ack at commit; a failing miss is answered with an error
  assign o_wack_valid = req && write && (serve_hit || merge_wr || alloc || err_write);
  assign o_wack.port = pass.port;
  assign o_wack.idx = pass.tag[WTRK_W-1:0];
  assign o_wack.err = err_write;
  assign o_wack_release = req && write;

  // Reads that do not read the data array give back their return-queue slots
  assign o_return_release = (req && pass.req_kind == REQ_READ && !serve_hit) ||
      (probe && pass.req_kind == REQ_READ && !probe_hit);

  // Replay queue
  assign o_replay_push = replay && !pass.from_replay;
  assign o_replay_requeue = replay && pass.from_replay;
  assign o_replay_done = req && !replay && pass.from_replay;
  assign o_replay_idx = pass.replay_idx;

  always_comb begin
    o_replay_req           = '0;
    o_replay_req.kind      = pass.req_kind;
    o_replay_req.addr      = pass.addr;
    o_replay_req.part      = pass.part;
    o_replay_req.port      = pass.port;
    o_replay_req.tag       = pass.tag;
    o_replay_req.not_ready = not_ready;
    o_replay_req.wmask     = pass.wmask;
    o_replay_req.wdata     = pass.data;
  end

  // Walker results, in pass order. The entry's valid bit and partition come from the state
  // RAM and its source from the tag record, so they hold also with an uncorrectable meta code;
  // a way with a tag or meta error answers an error.
  always_comb begin
    o_wres_valid = walk;
    o_wres       = '0;
    o_wres.hold  = pass.hold;
    if (walk_busy) begin
      o_wres.kind = WRES_BUSY;
    end else if (walk_error) begin
      o_wres.kind = WRES_ERROR;
    end else if (walk_line_wait || (walk_clean && clean_retry)) begin
      o_wres.kind = WRES_RETRY;
    end else begin
      o_wres.kind = WRES_DONE;
    end
    if (walk_inspect) begin
      o_wres.entry.valid    = way_valid;
      o_wres.entry.retained = way_valid && i_victim_info.retained;
      o_wres.entry.src_set  = i_victim_info.src_set;
      o_wres.entry.part     = way_part;
      o_wres.tag            = i_entry_tag;
      o_wres.dirty          = way_valid && i_p3.state.dirty[pway];
      o_wres.sct            = i_p3.sct;
    end
  end

  // Counter events. Occupancy follows the valid bits of the state RAM, which every tag write
  // that adds or removes a line updates.
  always_comb begin
    o_evt = '0;
    o_evt.access_part = pass.part;
    o_evt.hit = serve_hit;
    o_evt.miss = (merge_rd || merge_wr || alloc || err_write) && allocating;
    o_evt.ret_hit = probe_hit;
    o_evt.ret_insert = install && pass.retq && i_p3.install_ok;
    o_evt.occ_inc = (install && i_p3.install_ok) || walk_preset;
    o_evt.inc_part = pass.part;
    o_evt.occ_dec     = way_valid && (install || walk_preset || walk_inval ||
                                      (inval && i_p3.inval_done));
    o_evt.dec_part = way_part;
  end

  // Count valid lines for o_empty. The P3 events are registered and added a cycle later, so
  // they drive two flops and no adder, and the empty flag is taken from the count together
  // with the pending step.
  assign line_inc = o_evt.occ_inc;
  assign line_dec = o_evt.occ_dec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_count_r <= '0;
      line_up_r    <= 1'b0;
      line_down_r  <= 1'b0;
    end else if (init) begin
      line_count_r <= '0;
      line_up_r    <= 1'b0;
      line_down_r  <= 1'b0;
    end else begin
      line_up_r   <= line_inc && !line_dec;
      line_down_r <= line_dec && !line_inc;
      if (line_up_r) begin
        line_count_r <= line_count_r + 1'b1;
      end else if (line_down_r) begin
        line_count_r <= line_count_r - 1'b1;
      end
    end
  end

  // A pending step up never leaves zero, because the count never wraps
  always_comb begin
    if (line_up_r) begin
      o_empty = 1'b0;
    end else if (line_down_r) begin
      o_empty = line_count_r == LINE_COUNT_W'(1);
    end else begin
      o_empty = line_count_r == '0;
    end
  end

`ifndef SYNTHESIS
  // A forwarded victim's line is the one its MSHR compare took
  a_forward_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd |-> i_victim_addr == retained_line);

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

  // A request accepted while memory was not ready never merges, and a miss of it fails at
  // once: a write with an error ack, a read through an offered MSHR marked mem_err, which never
  // reads memory
  a_not_ready_no_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req && not_ready |-> !merge_rd && !merge_wr);

  a_not_ready_miss_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      miss && not_ready |-> err_write || replay ||
      (alloc && o_cmd.mem_err && o_cmd.idx == i_alloc_idx && !(o_cmd.probing && i_p3.mshr_hit)));

  // Only such a request is answered with an error here, so one accepted while memory was ready
  // waits for memory however memory-ready changes later
  a_ready_never_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_write || (o_cmd_valid && o_cmd.cmd == MCMD_ALLOC && o_cmd.mem_err) |-> req && not_ready);

  // At most one MSHR holds a line
  a_fwd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select |-> $onehot0(fwd_vec));

  // A retention needs room in the queue, and never moves a retained line again
  a_retain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retain |-> i_retq_room && !vret);

  // A clean reads out exactly the line the walker holds
  a_walk_clean_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clean_read |-> i_victim_addr == pass.addr);

  // The line count never wraps
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(line_down_r && line_count_r == '0) && !(line_up_r && line_count_r == '1));

  // A pass that writes nothing gives its own view as write data, because the lookup forwards
  // the write data to a younger pass of the same set or row whether it is written or not
  a_state_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_state_write |-> o_state_wdata == i_p3.state);

  a_sct_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_sct_write |-> o_sct_wrow == i_p3.sct);

  a_sct_wset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_sct_wset == i_p3.pass.sct_set);

  // A victim whose tag check failed is never read out, retained or forwarded, but its way is
  // still taken, and its install counts the line down
  a_failed_victim_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select && !i_victim_valid |-> !o_victim_read && !o_retq_push && !fwd &&
      !(dop_valid && pass.kind == PASS_SELECT));

  a_failed_victim_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select && found && !i_victim_valid |-> o_mres.kind == MRES_SELECTED && !o_mres.victim_valid);
`endif

endmodule
