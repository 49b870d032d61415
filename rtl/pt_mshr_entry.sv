// MSHR entry control

module pt_mshr_entry
  import pt_pkg::*;
  import pt_mshr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Commands for this entry
  input logic         i_alloc,
  input logic         i_merge_rd,
  input logic         i_merge_wr,
  input logic         i_probe_hit,
  input logic         i_probe_miss,
  input logic         i_fwd_cmd,
  input part_t        i_cmd_part,
  input mshr_target_t i_cmd_target,
  input logic         i_cmd_write,
  input logic         i_cmd_full,
  input logic         i_cmd_noalloc,
  input logic         i_cmd_mem_err,
  input logic         i_cmd_probing,
  input logic         i_cmd_read_now,

  // Offered for allocation: take the line of the command in P3
  input logic       i_offer,
  input line_addr_t i_offer_addr,

  // Memory read and fill beats, and the beat or forwarded half due in the next cycle
  input logic i_mrd_taken,
  input logic i_fill_next,
  input logic i_fill_next_beat,
  input logic i_fwd_next,
  input logic i_fill,
  input logic i_fill_beat,
  input logic i_fill_err,

  // Forwarded victim halves
  input logic i_fwd_half,
  input logic i_fwd_half_sel,
  input logic i_fwd_dirty,
  input logic i_fwd_poison,

  // Passes, their outcomes and the write-back. An outcome arrives a cycle after P3, and the
  // way and victim of a select at P3.
  input logic         i_pass_taken,
  input logic         i_mres,
  input mres_kind_e   i_mres_kind,
  input logic         i_mres_victim_valid,
  input logic         i_mres_now,
  input way_t         i_mres_way,
  input line_addr_t   i_mres_victim_addr,
  input victim_info_t i_mres_victim,
  input logic         i_wb_done,

  // Answer engine
  input logic i_ans_taken,
  input logic i_ans_done,

  // Registered view
  output logic         o_valid,
  output logic         o_busy,
  output logic         o_read_held,
  output logic         o_rd_mergeable,
  output logic         o_wr_mergeable,
  output line_addr_t   o_addr,
  output part_t        o_part,
  output logic         o_resv_valid,
  output way_t         o_resv_way,
  output logic         o_victim_valid,
  output line_addr_t   o_victim_addr,
  output victim_info_t o_victim,

  // Requests
  output logic      o_mrd_req,
  output logic      o_pass_req,
  output mop_kind_e o_pass_kind,
  output logic      o_wb_req,
  output logic      o_ans_req,

  // A memory read of this entry completed with an error
  output logic o_fill_error,

  // Line attributes
  output logic                            o_dirty,
  output logic                            o_err,
  output logic                            o_line_whole,
  output tcount_t                         o_num_targets,
  output mshr_target_t [MSHR_TARGETS-1:0] o_targets
);

  mshr_state_e                     state_r;
  mshr_state_e                     state_nxt;
  mshr_state_e                     state_step;
  mshr_state_e                     wait_step;
  mshr_state_e                     quiet_step;
  mshr_state_e                     cmd_step;
  logic                            cmd_override;
  logic                            fill_done_now;
  logic                            fill_nxt;
  logic                            quiet_valid;
  logic                            pass_frees;
  logic                            quiet_ans;
  logic                            valid_nxt;
  logic                            busy_nxt;
  logic                            pass_req_nxt;
  logic                            wb_req_nxt;
  mshr_state_e                     pass_step;
  logic                            waiting;
  mshr_state_e                     alloc_state;
  mshr_state_e                     finish_state;
  mshr_state_e                     line_state;
  line_addr_t                      addr_r;
  part_t                           part_r;
  logic                            noalloc_r;
  logic                            mem_err_r;
  logic                            answer_only_r;
  logic                            answer_only_nxt;
  logic                            need_data_r;
  logic                            fill_err_r;
  logic                            fill_err_nxt;
  logic                            beat_err_r;
  logic                            dirty_r;
  logic                            dirty_nxt;
  logic                            line_whole_r;
  logic                            line_whole_nxt;
  logic                            mrd_pending_r;
  logic                            mrd_pending_nxt;
  logic                            read_held_r;
  logic                            read_held_nxt;
  logic                            read_out_r;
  logic                            read_out_nxt;
  logic                            read_done;
  logic         [             1:0] beats_r;
  logic         [             1:0] beats_nxt;
  logic                            fwd_r;
  logic                            fwd_nxt;
  logic         [             1:0] fwd_halves_r;
  logic         [             1:0] fwd_halves_nxt;
  logic                            fwd_waiting;
  logic                            got_data;
  logic                            complete;
  logic                            fwd_waiting_quiet;
  logic                            read_busy;
  logic                            fill_err_quiet;
  logic                            dirty_quiet;
  logic                            fwd_poison_r;
  logic                            poison_quiet;
  logic                            line_error;
  tcount_t                         tcount_r;
  tcount_t                         tcount_nxt;
  mshr_target_t [MSHR_TARGETS-1:0] targets_r;
  logic                            ans_active_r;
  logic                            ans_done_r;
  logic                            ans_finished;
  logic                            resv_valid_r;
  logic                            resv_valid_nxt;
  way_t                            resv_way_r;
  logic                            victim_valid_r;
  logic                            victim_valid_nxt;
  line_addr_t                      victim_addr_r;
  victim_info_t                    victim_r;
  logic         [   BACKOFF_W-1:0] backoff_r;
  logic         [   BACKOFF_W-1:0] backoff_nxt;
  logic                            valid_r;
  logic                            busy_r;
  logic                            rd_mergeable_r;
  logic                            rd_mergeable_nxt;
  logic                            wr_mergeable_r;
  logic                            wr_mergeable_nxt;
  logic                            alloc_fill;
  logic                            merge_room;
  logic                            closing;
  logic                            read_first;
  logic                            pass_req_r;
  logic                            wb_req_r;
  logic                            ans_req_r;
  logic                            ans_req_nxt;

  // Track the memory read. Fill beats are counted even when the entry ignores their data,
  // because the entry may not be freed while its read is out.
  assign read_done = i_fill && beats_r[~i_fill_beat];
  assign read_out_nxt = (read_out_r && !read_done) || i_mrd_taken;
  assign mrd_pending_nxt = (mrd_pending_r && !i_mrd_taken && !i_fwd_cmd && !i_probe_hit) ||
      (i_probe_miss && read_held_r && !fwd_r && !i_fwd_cmd && !i_mrd_taken);
  assign read_held_nxt = read_held_r && !i_probe_miss && !i_probe_hit && !i_fwd_cmd;

  always_comb begin
    beats_nxt = beats_r;
    if (i_fill) beats_nxt[i_fill_beat] = 1'b1;
  end

  // Track a forwarded victim. From its announcement on, memory data and errors are ignored.
  assign fwd_nxt = fwd_r || i_fwd_cmd;

  always_comb begin
    fwd_halves_nxt = fwd_halves_r;
    if (i_fwd_half) fwd_halves_nxt[i_fwd_half_sel] = 1'b1;
  end

  assign fwd_waiting = fwd_nxt && (fwd_halves_nxt != 2'b11);
  assign fill_err_nxt = (fill_err_r || (i_fill && i_fill_err && !fwd_r)) && !i_fwd_cmd;

  // Find when the line is complete: its data has arrived, from memory or forwarded, and no
  // read of the entry is still out. The P3 command is left out here, because it arrives late
  // in the cycle, and is applied to the state last.
  assign fwd_waiting_quiet = fwd_r && (fwd_halves_nxt != 2'b11);
  assign got_data = fwd_r ? !fwd_waiting_quiet : (beats_nxt == 2'b11);

  // A read still to be issued keeps the entry waiting whether or not it is taken now, so the
  // read arbiter's grant stays out of these terms.
  assign read_busy = mrd_pending_r || (read_out_r && !read_done);
  assign complete = (!need_data_r || got_data) && !read_busy && !read_held_r && !fwd_waiting_quiet;
  assign fill_err_quiet = fill_err_r || (i_fill && i_fill_err && !fwd_r);
  assign dirty_quiet = dirty_r || (i_fwd_half && i_fwd_dirty);
  assign poison_quiet = fwd_poison_r || (i_fwd_half && i_fwd_poison);

  assign dirty_nxt = i_alloc ? i_cmd_write : (dirty_quiet || i_merge_wr) && !i_probe_hit;
  assign line_whole_nxt = i_alloc ? (i_cmd_write && i_cmd_full) :
      (line_whole_r || (fwd_nxt && !fwd_waiting) ||
       (need_data_r && !fwd_nxt && (beats_nxt == 2'b11) && !fill_err_nxt));

  // Count read targets
  always_comb begin
    tcount_nxt = tcount_r;
    if (i_alloc) begin
      tcount_nxt = i_cmd_write ? tcount_t'(0) : tcount_t'(1);
    end else if (i_probe_hit) begin
      tcount_nxt = '0;
    end else if (i_merge_rd) begin
      tcount_nxt = tcount_r + 1'b1;
    end
  end

  assign ans_finished = ans_done_r || (tcount_r == '0);
  assign finish_state = ans_finished ? ST_FREE : ST_DONE;

  // Pick the state after a complete line. An error or the no-allocate path ends in a
  // write-back of the written bytes, or in the answers alone. A clean forwarded line with an
  // uncorrectable word is not installed either, because DRAM holds a good copy.
  assign line_error   = fill_err_quiet || mem_err_r || noalloc_r ||
      (poison_quiet && !dirty_quiet);
  assign line_state   = !line_error ? ST_SELECT : (dirty_quiet ? ST_WB : finish_state);

  // Pick the state a new allocation enters
  always_comb begin
    if (i_cmd_probing) begin
      alloc_state = ST_PROBE;
    end else if (i_cmd_mem_err) begin
      alloc_state = ST_DONE;
    end else if (i_cmd_write && i_cmd_noalloc) begin
      alloc_state = ST_WB;
    end else if (i_cmd_write && i_cmd_full) begin
      alloc_state = ST_SELECT;
    end else begin
      alloc_state = ST_FILL;
    end
  end

  assign alloc_fill = !i_cmd_mem_err && !(i_cmd_write && (i_cmd_noalloc || i_cmd_full));
  assign read_first = alloc_fill && (!i_cmd_probing || i_cmd_read_now);

  // Step an entry that waits for its line, leaving out the P3 command
  always_comb begin
    wait_step = state_r;
    if (fill_done_now) wait_step = line_state;
    if ((state_r == ST_DISCARD) && !read_busy && !fwd_waiting_quiet) wait_step = ST_FREE;
  end

  // Step an entry that has its line: passes, write-back and answers
  always_comb begin
    pass_step        = state_r;
    resv_valid_nxt   = resv_valid_r;
    victim_valid_nxt = victim_valid_r;
    backoff_nxt      = backoff_r;

    unique case (state_r)
      ST_SELECT: begin
        if (i_pass_taken) pass_step = ST_SELECT_WAIT;
      end

      ST_SELECT_WAIT: begin
        if (i_mres) begin
          unique case (i_mres_kind)
            MRES_SELECTED: begin
              pass_step        = ST_INSTALL;
              resv_valid_nxt   = 1'b1;
              victim_valid_nxt = i_mres_victim_valid;
            end
            MRES_NO_WAY: begin
              pass_step = dirty_r ? ST_WB : finish_state;
            end
            MRES_RETRY: begin
              pass_step   = ST_BACKOFF;
              backoff_nxt = BACKOFF_W'(BACKOFF_CYCLES - 1);
            end
            default: ;
          endcase
        end
      end

      ST_BACKOFF: begin
        backoff_nxt = backoff_r - 1'b1;
        if (backoff_r == '0) pass_step = ST_SELECT;
      end

      ST_INSTALL: begin
        if (i_pass_taken) pass_step = ST_INSTALL_WAIT;
      end

      ST_INSTALL_WAIT: begin
        if (i_mres) begin
          resv_valid_nxt   = 1'b0;
          victim_valid_nxt = 1'b0;
          if (i_mres_kind == MRES_INSTALLED) begin
            pass_step = finish_state;
          end else begin
            pass_step = ST_SELECT;
          end
        end
      end

      ST_WB: begin
        if (i_pass_taken) pass_step = ST_WB_WAIT;
      end

      ST_WB_WAIT: begin
        if (i_wb_done) pass_step = finish_state;
      end

      ST_DONE: begin
        if (ans_finished) pass_step = ST_FREE;
      end

      default: ;
    endcase
  end

  // Choose between the two by the registered state
  assign waiting = state_r inside {ST_FREE, ST_PROBE, ST_FILL, ST_DISCARD};
  assign quiet_step = waiting ? wait_step : pass_step;
  assign fill_done_now = (state_r == ST_FILL) && complete;

  // Apply the P3 command last, because it arrives late in the cycle. A forward keeps the
  // entry waiting for its halves, and a merge in the cycle the line completes on the error
  // path adds a write-back or an answer.
  assign cmd_override = i_probe_hit || i_probe_miss || i_fwd_cmd ||
      (fill_done_now && line_error && (i_merge_wr || (i_merge_rd && !dirty_quiet)));

  always_comb begin
    if (i_probe_hit) begin
      cmd_step = (read_busy || fwd_waiting_quiet) ? ST_DISCARD : ST_FREE;
    end else if (i_probe_miss) begin
      cmd_step = ST_FILL;
    end else if (i_fwd_cmd) begin
      cmd_step = state_r;
    end else if (i_merge_wr) begin
      cmd_step = ST_WB;
    end else begin
      cmd_step = ST_DONE;
    end
  end

  assign state_step = cmd_override ? cmd_step : quiet_step;
  assign state_nxt = i_alloc ? alloc_state : state_step;

  // Keep an entry that only answers a read with an error out of the CAM. It holds no line and
  // never reads memory, so it may sit beside the entry that owns its line.
  assign answer_only_nxt = i_alloc ? (i_cmd_mem_err && !i_cmd_probing) : answer_only_r;

  // Derive the registered requests and views with the command terms outermost. An entry that
  // has its line is never in the waiting states, and leaves the CAM only when it is freed.
  assign pass_frees = ans_finished && ((state_r == ST_DONE) || ((state_r == ST_WB_WAIT) && i_wb_done) ||
      (i_mres && (((state_r == ST_SELECT_WAIT) && (i_mres_kind == MRES_NO_WAY) && !dirty_r) ||
                  ((state_r == ST_INSTALL_WAIT) && (i_mres_kind == MRES_INSTALLED)))));
  assign quiet_valid = waiting ? !(wait_step inside {ST_FREE, ST_DISCARD}) : !pass_frees;
  assign quiet_ans = (waiting ? !(wait_step inside {ST_FREE, ST_FILL, ST_PROBE, ST_DISCARD}) :
                                !pass_frees) &&
      (tcount_r != '0) && !ans_done_r && !i_ans_done && !ans_active_r && !i_ans_taken;
  assign fill_nxt = cmd_override ? (i_probe_miss || (i_fwd_cmd && (state_r == ST_FILL))) :
                                   (waiting && (wait_step == ST_FILL));
  assign valid_nxt = !answer_only_nxt && (i_alloc || (cmd_override ? !i_probe_hit : quiet_valid));
  assign busy_nxt = i_alloc || (cmd_override ? (!i_probe_hit || read_busy || fwd_waiting_quiet) :
                                               (waiting ? (wait_step != ST_FREE) : !pass_frees));
  assign pass_req_nxt = i_alloc ? (alloc_state == ST_SELECT) :
      ((quiet_step inside {ST_SELECT, ST_INSTALL}) && !cmd_override);
  assign wb_req_nxt = i_alloc ? (alloc_state == ST_WB) :
      (((quiet_step == ST_WB) && !i_fwd_cmd) || (fill_done_now && line_error && i_merge_wr));

  // Find the mergeable bits. An entry is mergeable while it waits for its line. A merge
  // decided at P3 reaches the entry a cycle later, so the bits drop a cycle before the line
  // can complete: when the beat that completes the memory data, or a forwarded half, arrives
  // in the next cycle. A write merge is refused in the cycle after a write to the same entry,
  // whose row the fill buffer is still writing.
  assign merge_room = i_merge_rd ? (tcount_r < tcount_t'(MSHR_TARGETS - 1)) :
                                   (tcount_r < tcount_t'(MSHR_TARGETS));
  assign closing = (i_fill_next && beats_nxt[~i_fill_next_beat]) || i_fwd_next;

  always_comb begin
    if (i_alloc) begin
      rd_mergeable_nxt = alloc_fill && !i_cmd_probing;
      wr_mergeable_nxt = alloc_fill && !i_cmd_probing && !i_cmd_write;
    end else begin
      rd_mergeable_nxt = fill_nxt && need_data_r && merge_room && !closing;
      wr_mergeable_nxt = fill_nxt && need_data_r && !i_merge_wr && !i_fwd_half && !closing;
    end
  end

  // Register the requests to the file's arbiters from the next state, so that each arbiter
  // starts from flops. A new allocation answers at once only a read that memory cannot serve.
  always_comb begin
    if (i_alloc) begin
      ans_req_nxt = !i_cmd_write && i_cmd_mem_err && !i_cmd_probing;
    end else begin
      ans_req_nxt = (quiet_ans && !i_fwd_cmd) || (i_merge_rd && fill_done_now);
    end
  end

  // Hold control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_FREE;
      noalloc_r      <= 1'b0;
      mem_err_r      <= 1'b0;
      answer_only_r  <= 1'b0;
      need_data_r    <= 1'b0;
      fill_err_r     <= 1'b0;
      beat_err_r     <= 1'b0;
      dirty_r        <= 1'b0;
      line_whole_r   <= 1'b0;
      mrd_pending_r  <= 1'b0;
      read_held_r    <= 1'b0;
      read_out_r     <= 1'b0;
      beats_r        <= '0;
      fwd_r          <= 1'b0;
      fwd_halves_r   <= '0;
      fwd_poison_r   <= 1'b0;
      tcount_r       <= '0;
      ans_active_r   <= 1'b0;
      ans_done_r     <= 1'b0;
      resv_valid_r   <= 1'b0;
      victim_valid_r <= 1'b0;
      backoff_r      <= '0;
      valid_r        <= 1'b0;
      busy_r         <= 1'b0;
      rd_mergeable_r <= 1'b0;
      wr_mergeable_r <= 1'b0;
      pass_req_r     <= 1'b0;
      wb_req_r       <= 1'b0;
      ans_req_r      <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      answer_only_r  <= answer_only_nxt;
      dirty_r        <= dirty_nxt;
      line_whole_r   <= line_whole_nxt;
      tcount_r       <= tcount_nxt;
      resv_valid_r   <= resv_valid_nxt;
      victim_valid_r <= victim_valid_nxt;
      backoff_r      <= backoff_nxt;
      valid_r        <= valid_nxt;
      busy_r         <= busy_nxt;
      rd_mergeable_r <= rd_mergeable_nxt;
      wr_mergeable_r <= wr_mergeable_nxt;
      pass_req_r     <= pass_req_nxt;
      wb_req_r       <= wb_req_nxt;
      ans_req_r      <= ans_req_nxt;
      if (i_alloc) begin
        noalloc_r     <= i_cmd_noalloc;
        mem_err_r     <= i_cmd_mem_err;
        need_data_r   <= alloc_fill;
        fill_err_r    <= 1'b0;
        beat_err_r    <= 1'b0;
        mrd_pending_r <= read_first && !i_mrd_taken;
        read_held_r   <= alloc_fill && i_cmd_probing && !i_cmd_read_now;
        read_out_r    <= i_mrd_taken;
        beats_r       <= '0;
        fwd_r         <= 1'b0;
        fwd_halves_r  <= '0;
        fwd_poison_r  <= 1'b0;
        ans_done_r    <= 1'b0;
      end else begin
        fill_err_r    <= fill_err_nxt;
        beat_err_r    <= beat_err_r || (i_fill && i_fill_err);
        mrd_pending_r <= mrd_pending_nxt;
        read_held_r   <= read_held_nxt;
        read_out_r    <= read_out_nxt;
        beats_r       <= beats_nxt;
        fwd_r         <= fwd_nxt;
        fwd_halves_r  <= fwd_halves_nxt;
        fwd_poison_r  <= poison_quiet;
        if (i_ans_done) ans_done_r <= 1'b1;

        // Keep a line forwarded during a walk out of the cache
        if (i_fwd_cmd && i_cmd_noalloc) noalloc_r <= 1'b1;
      end
      if (i_ans_taken) begin
        ans_active_r <= 1'b1;
      end else if (i_ans_done) begin
        ans_active_r <= 1'b0;
      end
    end
  end

  // Hold the line, targets and reservation
  always_ff @(posedge i_clk) begin
    if (i_offer) begin
      addr_r <= i_offer_addr;
    end
    if (i_alloc) begin
      part_r <= i_cmd_part;
    end
    if (i_alloc && !i_cmd_write) begin
      targets_r[0] <= i_cmd_target;
    end else if (i_merge_rd) begin
      targets_r[tcount_r[TARGET_W-1:0]] <= i_cmd_target;
    end
    if (i_mres_now && (state_r == ST_SELECT_WAIT)) begin
      resv_way_r    <= i_mres_way;
      victim_addr_r <= i_mres_victim_addr;
      victim_r      <= i_mres_victim;
    end
  end

  assign o_valid        = valid_r;
  assign o_busy         = busy_r;
  assign o_read_held    = read_held_r && !fwd_r;
  assign o_rd_mergeable = rd_mergeable_r;
  assign o_wr_mergeable = wr_mergeable_r;
  assign o_addr         = addr_r;
  assign o_part         = part_r;
  assign o_resv_valid   = resv_valid_r;
  assign o_resv_way     = resv_way_r;
  assign o_victim_valid = victim_valid_r;
  assign o_victim_addr  = victim_addr_r;
  assign o_victim       = victim_r;

  assign o_mrd_req      = mrd_pending_r;
  assign o_pass_req     = pass_req_r;
  assign o_pass_kind    = (state_r == ST_INSTALL) ? MOP_INSTALL : MOP_SELECT;
  assign o_wb_req       = wb_req_r;
  assign o_ans_req      = ans_req_r;

  assign o_fill_error   = read_done && (beat_err_r || i_fill_err);

  assign o_dirty        = dirty_r;
  assign o_err          = fill_err_r || mem_err_r;
  assign o_line_whole   = line_whole_r;
  assign o_num_targets  = tcount_r;
  assign o_targets      = targets_r;

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> state_r == ST_FREE);
  a_merge_rd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge_rd |-> $past(
      rd_mergeable_r
  ) && (state_r == ST_FILL) && need_data_r);
  a_merge_wr_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge_wr |-> $past(
      wr_mergeable_r
  ) && (state_r == ST_FILL) && need_data_r);
  a_offer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer |-> !busy_r);
  a_targets_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tcount_r <= tcount_t'(MSHR_TARGETS));
  a_fill_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill |-> read_out_r && !beats_r[i_fill_beat]);
  a_probe_result_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_hit || i_probe_miss |-> state_r == ST_PROBE);
  a_fwd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_cmd |-> (state_r inside {ST_PROBE, ST_FILL}) && !fwd_r);
  a_fwd_half_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_half |-> fwd_r && !fwd_halves_r[i_fwd_half_sel]);
  a_mres_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mres && (state_r == ST_SELECT_WAIT) |->
      i_mres_kind inside {MRES_SELECTED, MRES_NO_WAY, MRES_RETRY});
  a_mres_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mres && (state_r == ST_INSTALL_WAIT) |->
      i_mres_kind inside {MRES_INSTALLED, MRES_REJECTED});
  a_mres_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mres |-> state_r inside {ST_SELECT_WAIT, ST_INSTALL_WAIT});
  a_mres_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mres_now |=> i_mres);
  a_pass_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_taken |-> o_pass_req || o_wb_req);
  a_mrd_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mrd_taken |-> mrd_pending_r || (i_alloc && read_first) ||
                      (i_probe_miss && read_held_r && !fwd_r));
  a_wb_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_done |-> state_r == ST_WB_WAIT);
  a_ans_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_taken |-> o_ans_req);
  a_ans_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_done |-> ans_active_r);
  a_free_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (state_nxt == ST_FREE) |->
      (ans_done_r || (tcount_nxt == '0)) && !ans_active_r && !mrd_pending_nxt && !read_out_nxt &&
      !fwd_waiting);
  a_resv_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_valid_r |-> state_r inside {ST_INSTALL, ST_INSTALL_WAIT});
  a_requests_match_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_req_r == (state_r inside {ST_SELECT, ST_INSTALL}) && wb_req_r == (state_r == ST_WB) &&
      ans_req_r == (!(state_r inside {ST_FREE, ST_FILL, ST_PROBE, ST_DISCARD}) &&
                    (tcount_r != '0) && !ans_done_r && !ans_active_r));
  a_mergeable_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_mergeable_r || wr_mergeable_r) |-> (state_r == ST_FILL) && need_data_r);
  a_rd_mergeable_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_mergeable_r |-> tcount_r < tcount_t'(MSHR_TARGETS));
  a_probe_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_PROBE, ST_DISCARD} |-> !ans_active_r && !resv_valid_r);
  a_discard_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_DISCARD |-> (tcount_r == '0) && !mrd_pending_r && !read_held_r);
  a_valid_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r == (!(state_r inside {ST_FREE, ST_DISCARD}) && !answer_only_r) &&
      busy_r == (state_r != ST_FREE));

  // An entry of a request accepted while memory was not ready never reads memory, and one that
  // only answers goes straight to its answers
  a_mem_err_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mem_err_r |-> !mrd_pending_r && !read_out_r && !read_held_r && !need_data_r);
  a_answer_only_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_only_r |-> mem_err_r && (state_r inside {ST_DONE, ST_FREE}));
`endif

endmodule
