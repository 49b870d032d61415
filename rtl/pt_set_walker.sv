// Set walker

module pt_set_walker
  import pt_pkg::*;
  import pt_walk_pkg::*;
(
  input logic      i_clk,
  input logic      i_rst_n,
  input slice_t    i_slice_id,
  input logic      i_mem_ready,
  input logic      i_car_live,
  input way_mask_t i_lock_mask,

  // Command from the controller
  input  logic      i_start,
  input  walk_cmd_t i_cmd,
  output logic      o_busy,
  output logic      o_done,
  output logic      o_idle,

  // Operations into the slice pipeline and their outcomes
  output logic      o_wop_valid,
  input  logic      i_wop_ready,
  output walk_op_t  o_wop,
  input  logic      i_wres_valid,
  input  walk_res_t i_wres,

  // Ways the walker holds, and the lines it is removing
  output logic       [WALK_HOLDS-1:0] o_hold_valid,
  output set_t       [WALK_HOLDS-1:0] o_hold_set,
  output way_t       [WALK_HOLDS-1:0] o_hold_way,
  output logic       [WALK_HOLDS-1:0] o_hold_addr_valid,
  output line_addr_t [WALK_HOLDS-1:0] o_hold_addr,

  // Drain tracking in the slice. A write-back buffer entry is freed when the memory port
  // returns its credit, once the line is in the write table.
  input logic [NUM_MSHR-1:0] i_mshr_busy,
  input logic [NUM_MSHR-1:0] i_mshr_free,
  input logic                i_retq_empty,
  input logic [     WBB_W:0] i_wbb_count,
  input logic                i_wbb_free,

  // Lines entering the write-back buffer
  input logic       i_wb_push_valid,
  input line_addr_t i_wb_push_addr,

  // Reads for requesters in the slice, the lines they found poisoned, and the hold on such
  // reads while no slot is left for their lines
  input  logic        i_read_grant,
  input  logic        i_read_release,
  input  logic        i_read_done,
  input  logic        i_poison_valid,
  input  poison_rep_t i_poison,
  output logic        o_read_hold,
  output logic        o_poison_idle
);

  localparam int unsigned WBB_COUNT_W = WBB_W + 1;
  localparam int unsigned SLOT_W = $clog2(WALK_SLOTS);
  localparam int unsigned SPLIT_LO_W = LINE_ADDR_W / 2;
  localparam int unsigned SPLIT_HI_W = LINE_ADDR_W - SPLIT_LO_W;
  localparam int unsigned ROW_W = SCT_K * (SET_W + 1);

  // Results of the slice, registered
  logic                             wres_valid_r;
  walk_res_t                        wres_r;
  logic                             wb_push_valid_r;
  line_addr_t                       wb_push_addr_r;

  // Command and walk bounds
  walk_phase_e                      phase_r;
  walk_cmd_t                        cmd_r;
  way_t                             way_lo_r;
  way_t                             way_hi_r;
  logic                             preset_pass_r;
  line_addr_t                       range_span_r;
  logic                             range_empty_r;
  line_addr_t                       window_last_r;
  logic         [     SPLIT_LO_W:0] span_lo_r;
  line_addr_t                       window_size_r;
  logic         [     SPLIT_HI_W:0] span_hi;
  line_addr_t                       range_lo_r;
  line_addr_t                       range_hi_r;
  set_t                             home_first_r;
  logic         [  SET_COUNT_W-1:0] home_count_r;
  logic                             range_rows_r;
  logic         [WALK_SETTLE_W-1:0] settle_r;
  logic                             busy_r;
  logic                             done_r;
  logic         [     NUM_MSHR-1:0] mshr_wait_r;
  logic         [  WBB_COUNT_W-1:0] wbb_wait_r;
  logic                             run_end;
  logic                             pass_restart;
  logic                             pass_again;

  // Skipped ways as they stand: where a maintenance walk starts each set, the ways it passes
  // over there, and the ways this pass has passed over so far
  way_mask_t                        skip_mask;
  way_t                             open_first;
  way_mask_t                        open_below;
  way_t                             next_lo_r;
  way_mask_t                        next_skip_r;
  way_mask_t                        passed_skip_r;
  way_mask_t                        decide_skip;
  logic                             set_step;
  logic                             maint_sets;

  // Start decode
  logic                             range_all;
  logic         [  SET_COUNT_W-1:0] start_count;
  logic         [          WAY_W:0] start_way_lo;
  way_t                             start_way_hi;
  logic                             start_ways_none;
  logic                             start_skip;

  // Generator
  set_t                             gen_set_r;
  way_t                             gen_way_r;
  logic         [  SET_COUNT_W-1:0] gen_left_r;
  logic         [   SCT_SLOT_W-1:0] dest_slot_r;
  way_t                             dest_way_r;
  set_t                             last_row_set_r;
  logic                             last_row_valid_r;
  logic                             row_valid;
  logic         [        ROW_W-1:0] row_head;
  set_t         [        SCT_K-1:0] row_dest;
  logic         [        SCT_K-1:0] row_usable;
  logic         [        ROW_W-1:0] row_push_data;
  set_t         [        SCT_K-1:0] push_dest;
  logic         [        SCT_K-1:0] push_usable;
  logic                             row_full;
  logic                             row_push;
  logic                             row_pop;
  set_t                             dest_set;
  logic                             dest_usable;
  logic                             dest_step;
  set_t                             cand_set;
  way_t                             cand_way;
  logic                             row_conflict;
  logic                             gen_conflict;
  logic                             row_ok;
  logic                             gen_ok;
  logic                             alloc;
  logic         [   WALK_SLOTS-1:0] slot_free;
  logic         [       SLOT_W-1:0] free_index;
  logic                             free_any;
  logic                             slots_idle;

  // Way slots
  slot_state_e  [   WALK_SLOTS-1:0] slot_state_r;
  slot_state_e  [   WALK_SLOTS-1:0] slot_state_nxt;
  set_t         [   WALK_SLOTS-1:0] slot_set_r;
  way_t         [   WALK_SLOTS-1:0] slot_way_r;
  logic         [   WALK_SLOTS-1:0] slot_window_r;
  logic         [   WALK_SLOTS-1:0] slot_skip_r;
  victim_info_t [   WALK_SLOTS-1:0] slot_entry_r;
  line_addr_t   [   WALK_SLOTS-1:0] slot_line_r;
  logic         [   WALK_SLOTS-1:0] slot_dirty_r;
  logic         [   WALK_SLOTS-1:0] slot_err_r;
  logic         [   WALK_SLOTS-1:0] slot_in_range_r;
  logic         [   WALK_SLOTS-1:0] slot_part_hit_r;
  wop_kind_e    [   WALK_SLOTS-1:0] slot_op_r;
  logic         [   WALK_SLOTS-1:0] slot_writeback_r;
  line_addr_t   [   WALK_SLOTS-1:0] slot_addr_r;
  logic         [   WALK_SLOTS-1:0] slot_preset_r;
  line_addr_t   [   WALK_SLOTS-1:0] slot_preset_addr_r;
  logic         [   WALK_SLOTS-1:0] slot_want_row_r;
  backoff_t     [   WALK_SLOTS-1:0] slot_count_r;
  logic         [   WALK_SLOTS-1:0] fill;
  logic         [   WALK_SLOTS-1:0] take_entry;
  logic         [   WALK_SLOTS-1:0] act_done;
  logic         [   WALK_SLOTS-1:0] wb_arrived;
  logic         [   WALK_SLOTS-1:0] back_off;
  logic         [   WALK_SLOTS-1:0] to_preset;

  // Inspection results, decoded once for the slot they answer
  logic         [       SLOT_W-1:0] res_slot;
  logic                             res_entry;
  line_addr_t                       res_line;
  logic                             res_in_range;
  logic                             res_part_hit;

  // Poisoned-line slots
  logic         [ POISON_SLOTS-1:0] poison_owned;
  logic         [ POISON_SLOTS-1:0] poison_ready;
  logic         [ POISON_SLOTS-1:0] poison_ready_nxt;
  walk_op_t     [ POISON_SLOTS-1:0] poison_op;
  logic         [ POISON_SLOTS-1:0] poison_issue;
  logic         [   WALK_SLOTS-1:0] walk_owned;
  logic                             walk_result;

  // Offers, issue and results of the walk's slots
  logic         [   WALK_SLOTS-1:0] walk_ready;
  logic         [   WALK_SLOTS-1:0] walk_ready_nxt;
  walk_op_t     [   WALK_SLOTS-1:0] walk_op;
  logic         [   WALK_SLOTS-1:0] walk_issue;
  logic                             walk_queued;
  logic         [   WALK_SLOTS-1:0] result_hit;

  // Register the results, which the slice decides late in P3, and the lines entering the
  // write-back buffer with them, which keeps the two in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wres_valid_r    <= 1'b0;
      wb_push_valid_r <= 1'b0;
    end else begin
      wres_valid_r    <= i_wres_valid;
      wb_push_valid_r <= i_wb_push_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wres_r         <= i_wres;
    wb_push_addr_r <= i_wb_push_addr;
  end

  // Decode the bounds of a new command
  assign range_all = !range_empty_r && (range_span_r >= LINE_ADDR_W'(NUM_SETS - 1));

  always_comb begin
    start_way_lo = '0;
    start_way_hi = way_t'(NUM_WAYS - 1);
    start_count  = SET_COUNT_W'(NUM_SETS);
    start_skip   = 1'b0;
    unique case (cmd_r.kind)
      WCMD_MAINT: begin
        unique case (cmd_r.scope)
          MSCOPE_RANGE: begin
            if (range_empty_r) begin
              start_count = '0;
            end else if (!range_all) begin
              start_count = SET_COUNT_W'(range_span_r[SET_W-1:0]) + 1'b1;
            end
          end
          MSCOPE_SETWAY: begin
            start_way_lo = {1'b0, cmd_r.way};
            start_way_hi = cmd_r.way;
            start_count  = SET_COUNT_W'(1);
            start_skip   = cmd_r.slice != i_slice_id;
          end
          default: ;
        endcase
      end
      WCMD_CAR_FLUSH, WCMD_CAR_DISCARD: begin
        start_way_hi = way_t'(cmd_r.car_ways - 1'b1);
      end
      default: ;
    endcase
  end

  assign start_ways_none        = start_way_lo > {1'b0, start_way_hi};

  // Pick the next (set, way) to inspect: retained-copy destinations first, then home sets.
  // Whether a destination lies outside the covered home sets was found when its row was kept.
  assign {row_dest, row_usable} = row_head;
  assign dest_set               = row_dest[dest_slot_r];
  assign dest_usable            = row_usable[dest_slot_r];

  // Compare both candidates with the owned ways, and choose between them last
  assign cand_set               = row_valid ? dest_set : gen_set_r;
  assign cand_way               = row_valid ? dest_way_r : gen_way_r;

  always_comb begin
    row_conflict = 1'b0;
    gen_conflict = 1'b0;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      slot_free[i] = slot_state_r[i] == SLOT_IDLE;
      if (!slot_free[i] && slot_set_r[i] == dest_set && slot_way_r[i] == dest_way_r) begin
        row_conflict = 1'b1;
      end
      if (!slot_free[i] && slot_set_r[i] == gen_set_r && slot_way_r[i] == gen_way_r) begin
        gen_conflict = 1'b1;
      end
    end
    for (int i = 0; i < POISON_SLOTS; i++) begin
      if (poison_owned[i] && o_hold_set[WALK_SLOTS+i] == dest_set &&
          o_hold_way[WALK_SLOTS+i] == dest_way_r) begin
        row_conflict = 1'b1;
      end
      if (poison_owned[i] && o_hold_set[WALK_SLOTS+i] == gen_set_r &&
          o_hold_way[WALK_SLOTS+i] == gen_way_r) begin
        gen_conflict = 1'b1;
      end
    end
  end

  assign row_ok     = dest_usable && !row_conflict;
  assign gen_ok     = (gen_left_r != '0) && !gen_conflict;

  assign slots_idle = &slot_free;

  pt_find_first #(
    .N(WALK_SLOTS)
  ) u_free (
    .i_bits (slot_free),
    .o_index(free_index),
    .o_any  (free_any)
  );

  assign alloc = (phase_r == WALK_RUN) && free_any && (row_valid ? row_ok : gen_ok);
  assign dest_step = row_valid && (!dest_usable || (alloc && dest_way_r == way_hi_r));
  assign row_pop = dest_step && (dest_slot_r == SCT_SLOT_W'(SCT_K - 1));

  // A CAR entry walks every way twice: every set first loses the window's lines and what its
  // locked ways hold, and the second pass presets the locked ways. A window line is preset
  // only once no copy of it is left in the slice, because a retained copy may sit in a set
  // the first pass reaches later than the line's home set.
  assign run_end = (phase_r == WALK_RUN) && (gen_left_r == '0) && !row_valid && slots_idle;
  assign pass_restart = run_end && (cmd_r.kind == WCMD_CAR_ENTER) && !preset_pass_r;

  // A maintenance walk skips a way only while it is locked and CAR is live. A flush or discard
  // exit keeps its locks until its own walk ends but ends CAR at once, and a keep exit unlocks
  // at once, so an exit during the walk opens ways that earlier sets skipped. The pass is then
  // walked again whenever a way it passed over is open at its end. Nothing starts being
  // skipped during a maintenance walk, because a CAR entry waits for the command to finish,
  // so this repeats at most once per exit.
  assign skip_mask = i_car_live ? i_lock_mask : '0;
  assign pass_again = run_end && (cmd_r.kind == WCMD_MAINT) && ((passed_skip_r & ~skip_mask) != '0);

  // Find the first open way. With every way skipped, the set's last way is still inspected,
  // and left alone when its slot decides.
  always_comb begin
    open_first = way_t'(NUM_WAYS - 1);
    for (int w = NUM_WAYS - 2; w >= 0; w--) begin
      if (!skip_mask[w]) open_first = way_t'(w);
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      open_below[w] = way_t'(w) < open_first;
    end
  end

  // Register where the next set starts, so the skipped ways stay off the generator's path
  assign maint_sets = (cmd_r.kind == WCMD_MAINT) && (cmd_r.scope != MSCOPE_SETWAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_lo_r   <= '0;
      next_skip_r <= '0;
    end else if (maint_sets) begin
      next_lo_r   <= open_first;
      next_skip_r <= open_below;
    end else begin
      next_lo_r   <= way_lo_r;
      next_skip_r <= '0;
    end
  end

  // Collect the ways passed over: those below a set's first way, and those whose slot found
  // them skipped
  assign set_step = (alloc && !row_valid && gen_way_r == way_hi_r) || dest_step;

  always_comb begin
    decide_skip = '0;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (slot_state_r[i] == SLOT_DECIDE && slot_skip_r[i]) begin
        decide_skip[slot_way_r[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || phase_r == WALK_SETTLE_IN) begin
      passed_skip_r <= '0;
    end else if (cmd_r.kind == WCMD_MAINT) begin
      passed_skip_r <= passed_skip_r | decide_skip | (set_step ? next_skip_r : '0);
    end
  end

  // Step the generator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_set_r        <= '0;
      gen_way_r        <= '0;
      gen_left_r       <= '0;
      dest_slot_r      <= '0;
      dest_way_r       <= '0;
      last_row_set_r   <= '0;
      last_row_valid_r <= 1'b0;
    end else if (phase_r == WALK_SETTLE_IN) begin
      gen_set_r        <= '0;
      gen_way_r        <= start_way_lo[WAY_W-1:0];
      gen_left_r       <= (start_ways_none || start_skip) ? '0 : start_count;
      dest_slot_r      <= '0;
      dest_way_r       <= start_way_lo[WAY_W-1:0];
      last_row_valid_r <= 1'b0;
      if (cmd_r.kind == WCMD_MAINT && cmd_r.scope == MSCOPE_RANGE) begin
        gen_set_r <= addr_set(cmd_r.start);
      end else if (cmd_r.kind == WCMD_MAINT && cmd_r.scope == MSCOPE_SETWAY) begin
        gen_set_r <= cmd_r.set;
      end
    end else if (pass_restart) begin
      gen_set_r  <= '0;
      gen_way_r  <= '0;
      gen_left_r <= SET_COUNT_W'(NUM_SETS);
    end else begin
      if (alloc && !row_valid) begin
        if (gen_way_r == way_hi_r) begin
          gen_way_r  <= next_lo_r;
          gen_set_r  <= gen_set_r + 1'b1;
          gen_left_r <= gen_left_r - 1'b1;
        end else begin
          gen_way_r <= gen_way_r + 1'b1;
        end
      end

      if (dest_step) begin
        dest_slot_r <= dest_slot_r + 1'b1;
        dest_way_r  <= next_lo_r;
      end else if (alloc && row_valid) begin
        dest_way_r <= dest_way_r + 1'b1;
      end

      if (row_push) begin
        last_row_set_r   <= slot_set_r[res_slot];
        last_row_valid_r <= 1'b1;
      end
    end
  end

  // Keep the SCT row of each covered set of a range, once per set, with the pointers whose
  // destinations lie outside the covered sets
  assign walk_result = wres_valid_r && (wres_r.hold < WALK_HOLD_W'(WALK_SLOTS));
  assign res_slot = wres_r.hold[SLOT_W-1:0];
  assign res_entry = walk_result && (wres_r.kind inside {WRES_DONE, WRES_ERROR}) &&
      (slot_state_r[res_slot] == SLOT_INSPECT_WAIT);

  always_comb begin
    for (int k = 0; k < SCT_K; k++) begin
      set_t offset;
      push_dest[k] = wres_r.sct[k].dest;
      offset = wres_r.sct[k].dest - home_first_r;
      push_usable[k] = wres_r.sct[k].valid && (wres_r.sct[k].count != '0) &&
          (SET_COUNT_W'(offset) >= home_count_r);
    end
    row_push = 1'b0;
    if (res_entry && slot_want_row_r[res_slot]) begin
      row_push = !last_row_valid_r || (last_row_set_r != slot_set_r[res_slot]);
      row_push = row_push && (wres_r.sct[0].valid || wres_r.sct[1].valid ||
          wres_r.sct[2].valid || wres_r.sct[3].valid);
    end
  end

  assign row_push_data = {push_dest, push_usable};

  pt_fifo #(
    .WIDTH(ROW_W),
    .DEPTH(WALK_SLOTS)
  ) u_rows (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (row_push),
    .i_data (row_push_data),
    .i_pop  (row_pop),
    .o_data (row_head),
    .o_valid(row_valid),
    .o_full (row_full)
  );

  // Sequence the command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= WALK_IDLE;
      preset_pass_r <= 1'b0;
      settle_r      <= '0;
      mshr_wait_r   <= '0;
      wbb_wait_r    <= '0;
      busy_r        <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      mshr_wait_r <= mshr_wait_r & ~i_mshr_free;
      done_r      <= 1'b0;

      unique case (phase_r)
        WALK_IDLE: begin
          if (i_start) begin
            busy_r        <= 1'b1;
            preset_pass_r <= 1'b0;
            settle_r      <= WALK_SETTLE_W'(WALK_START_SETTLE);
            mshr_wait_r   <= i_mshr_busy & ~i_mshr_free;
            phase_r       <= WALK_SETTLE_IN;
          end
        end

        WALK_SETTLE_IN: begin
          settle_r <= settle_r - 1'b1;
          if (settle_r == '0) begin
            phase_r <= start_skip ? WALK_DONE : WALK_DRAIN_IN;
            done_r  <= start_skip;
          end
        end

        WALK_DRAIN_IN: begin
          if (mshr_wait_r == '0 && i_retq_empty) begin
            phase_r <= WALK_RUN;
          end
        end

        WALK_RUN: begin
          if (pass_restart) begin
            preset_pass_r <= 1'b1;
          end else if (pass_again) begin
            settle_r <= WALK_SETTLE_W'(WALK_START_SETTLE);
            phase_r  <= WALK_SETTLE_IN;
          end else if (run_end) begin
            settle_r <= WALK_SETTLE_W'(WALK_END_SETTLE);
            phase_r  <= WALK_SETTLE_OUT;
          end
        end

        // The walk's own write-backs are in the write-back buffer by now, because each slot
        // waits for its line there. The settle leaves time for a victim that an install took
        // from a way before the walker reached it. The buffer frees its entries in order, each
        // once its line is in the memory port's write table, so the walk is done when every
        // entry held at this point has been freed.
        WALK_SETTLE_OUT: begin
          settle_r <= settle_r - 1'b1;
          if (settle_r == '0) begin
            wbb_wait_r <= i_wbb_count - WBB_COUNT_W'(i_wbb_free);
            phase_r    <= WALK_DRAIN_OUT;
          end
        end

        WALK_DRAIN_OUT: begin
          if (wbb_wait_r == '0) begin
            phase_r <= WALK_DONE;
            done_r  <= 1'b1;
          end else if (i_wbb_free) begin
            wbb_wait_r <= wbb_wait_r - 1'b1;
          end
        end

        WALK_DONE: begin
          phase_r <= WALK_IDLE;
          busy_r  <= 1'b0;
        end

        default: begin
          phase_r <= WALK_IDLE;
          busy_r  <= 1'b0;
        end
      endcase
    end
  end

  // Decode the bounds over the settle cycles, so no adder follows the command input. The range
  // span is split into halves a cycle apart, the borrow registered between them. The window's
  // base is aligned to its size, so its last line needs no sum. These registers are loaded
  // before the walk reads them, so they take no reset.
  always_ff @(posedge i_clk) begin
    if (phase_r == WALK_IDLE && i_start) begin
      cmd_r <= i_cmd;
    end

    if (phase_r == WALK_SETTLE_IN) begin
      span_lo_r <= {1'b0, cmd_r.last[SPLIT_LO_W-1:0]} - {1'b0, cmd_r.start[SPLIT_LO_W-1:0]};
      range_span_r <= {span_hi[SPLIT_HI_W-1:0], span_lo_r[SPLIT_LO_W-1:0]};
      range_empty_r <= span_hi[SPLIT_HI_W];
      window_size_r <= car_lines(cmd_r.car_ways, cmd_r.slices_log2) - 1'b1;
      window_last_r <= cmd_r.car_base | window_size_r;
      range_lo_r <= (cmd_r.kind == WCMD_CAR_ENTER) ? cmd_r.car_base : cmd_r.start;
      range_hi_r <= (cmd_r.kind == WCMD_CAR_ENTER) ? window_last_r : cmd_r.last;
      home_first_r <= addr_set(cmd_r.start);
      home_count_r <= start_count;
      range_rows_r <= (cmd_r.kind == WCMD_MAINT) && (cmd_r.scope == MSCOPE_RANGE) &&
          !range_all && !range_empty_r;
    end

    if (phase_r == WALK_SETTLE_IN) begin
      way_lo_r <= start_way_lo[WAY_W-1:0];
      way_hi_r <= start_way_hi;
    end
  end

  // Upper half of the split span
  assign span_hi = {1'b0, cmd_r.last[LINE_ADDR_W-1:SPLIT_LO_W]} -
      {1'b0, cmd_r.start[LINE_ADDR_W-1:SPLIT_LO_W]} - (SPLIT_HI_W + 1)'(span_lo_r[SPLIT_LO_W]);

  // Status from flops of their own, because they leave the slice
  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_idle = phase_r == WALK_IDLE;

  // Decode an inspection result for its slot: the line's address and its scope compares are
  // registered with the entry, so the decision only combines flops
  assign res_line = entry_line(
      wres_r.tag, slot_set_r[res_slot], wres_r.entry.retained, wres_r.entry.src_set
  );
  assign res_in_range = line_at_least(res_line, range_lo_r) && line_at_least(range_hi_r, res_line);
  assign res_part_hit = wres_r.entry.part == cmd_r.part;

  // Way slots
  for (genvar i = 0; i < WALK_SLOTS; i++) begin : g_slot
    logic       scope_hit;
    logic       act;
    logic       preset;
    wop_kind_e  act_op;
    logic       act_writeback;
    line_addr_t preset_addr;

    assign preset_addr = car_line(
        cmd_r.car_base, slot_way_r[i], slot_set_r[i], i_slice_id, cmd_r.slices_log2
    );

    // Decide from the inspected entry. An entry with a tag error is invalidated without
    // write-back whatever the command, because its address cannot be trusted.
    always_comb begin
      unique case (cmd_r.scope)
        MSCOPE_RANGE: scope_hit = slot_in_range_r[i];
        MSCOPE_PART:  scope_hit = slot_part_hit_r[i];
        default:      scope_hit = 1'b1;
      endcase
    end

    always_comb begin
      act           = 1'b0;
      act_op        = WOP_INVAL;
      act_writeback = cmd_r.writeback;
      preset        = (cmd_r.kind == WCMD_CAR_ENTER) && preset_pass_r && slot_window_r[i];
      unique case (cmd_r.kind)
        WCMD_MAINT: begin
          act_writeback = cmd_r.op[0];
          if (cmd_r.op == 2'd1) begin
            act_op = WOP_CLEAN;
            act    = slot_entry_r[i].valid && scope_hit && slot_dirty_r[i];
          end else begin
            act = slot_entry_r[i].valid && scope_hit && (cmd_r.op != '0);
          end
        end
        // Take memory-ready as it stands at the decision, because it can rise during the
        // entry and every line removed after that must be written back
        WCMD_CAR_ENTER: begin
          act_writeback = i_mem_ready;
          act           = slot_entry_r[i].valid && (slot_window_r[i] || slot_in_range_r[i]);
        end
        default: act = slot_entry_r[i].valid;
      endcase
      if (slot_err_r[i]) begin
        act           = 1'b1;
        act_op        = WOP_INVAL;
        act_writeback = 1'b0;
      end

      // Leave a skipped way alone, tag error included
      if (cmd_r.kind == WCMD_MAINT && slot_skip_r[i]) begin
        act = 1'b0;
      end
    end

    assign result_hit[i] = walk_result && (wres_r.hold == WALK_HOLD_W'(i));

    // Events of the slot, shared by its state and its data registers
    assign fill[i] = (slot_state_r[i] == SLOT_IDLE) && alloc && (free_index == SLOT_W'(i));
    assign take_entry[i] = (slot_state_r[i] == SLOT_INSPECT_WAIT) && result_hit[i] &&
        (wres_r.kind inside {WRES_DONE, WRES_ERROR});
    assign act_done[i] = (slot_state_r[i] == SLOT_ACT_WAIT) && result_hit[i] &&
        (wres_r.kind == WRES_DONE);
    assign wb_arrived[i] = (slot_state_r[i] == SLOT_WB_WAIT) && wb_push_valid_r &&
        (wb_push_addr_r == slot_addr_r[i]);
    assign back_off[i] = result_hit[i] && ((slot_state_r[i] == SLOT_INSPECT_WAIT) ?
        !take_entry[i] : !act_done[i]);
    assign to_preset[i] = slot_preset_r[i] && ((act_done[i] && !wres_r.readout) || wb_arrived[i]);

    // Step the slot
    always_comb begin
      slot_state_nxt[i] = slot_state_r[i];
      unique case (slot_state_r[i])
        SLOT_IDLE: if (fill[i]) slot_state_nxt[i] = SLOT_HOLD;

        SLOT_HOLD: slot_state_nxt[i] = SLOT_INSPECT;

        SLOT_INSPECT: if (walk_issue[i]) slot_state_nxt[i] = SLOT_INSPECT_WAIT;

        // A busy way is reserved for an install. The way stays held while the slot waits, so
        // no later selection takes it, and the wait ends with that one install.
        SLOT_INSPECT_WAIT: begin
          if (take_entry[i]) slot_state_nxt[i] = SLOT_DECIDE;
          else if (back_off[i]) slot_state_nxt[i] = SLOT_BACKOFF;
        end

        SLOT_DECIDE: slot_state_nxt[i] = (act || preset) ? SLOT_ACT_HOLD : SLOT_IDLE;

        SLOT_ACT_HOLD: slot_state_nxt[i] = SLOT_ACT;

        SLOT_ACT: if (walk_issue[i]) slot_state_nxt[i] = SLOT_ACT_WAIT;

        // A line read out stays held until the write-back buffer shows it, because until then
        // no other compare of the hazard CAM sees it. A busy or retry answer keeps the way and
        // the line held and offers the operation again: the line's address makes every new
        // request of it replay, so no new miss of the line can start, and the one in flight
        // ends.
        SLOT_ACT_WAIT: begin
          if (act_done[i] && wres_r.readout) slot_state_nxt[i] = SLOT_WB_WAIT;
          else if (act_done[i]) slot_state_nxt[i] = to_preset[i] ? SLOT_ACT_HOLD : SLOT_IDLE;
          else if (back_off[i]) slot_state_nxt[i] = SLOT_ACT_BACKOFF;
        end

        SLOT_WB_WAIT: begin
          if (wb_arrived[i]) slot_state_nxt[i] = to_preset[i] ? SLOT_ACT_HOLD : SLOT_IDLE;
        end

        SLOT_ACT_BACKOFF: if (slot_count_r[i] == '0) slot_state_nxt[i] = SLOT_ACT;

        SLOT_BACKOFF: if (slot_count_r[i] == '0) slot_state_nxt[i] = SLOT_INSPECT;

        default: slot_state_nxt[i] = SLOT_IDLE;
      endcase
    end

    // Keep the offer in a flop of its own, formed from the cycles before the offer and not from
    // the slot's next state, because that state follows the generator
    assign walk_ready_nxt[i] = (slot_state_r[i] inside {SLOT_HOLD, SLOT_ACT_HOLD}) ||
        ((slot_state_r[i] inside {SLOT_BACKOFF, SLOT_ACT_BACKOFF}) && slot_count_r[i] == '0) ||
        (walk_ready[i] && !walk_issue[i]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_state_r[i] <= SLOT_IDLE;
        walk_ready[i]   <= 1'b0;
      end else begin
        slot_state_r[i] <= slot_state_nxt[i];
        walk_ready[i]   <= walk_ready_nxt[i];
      end
    end

    // Load the slot's data, which the state guards, so it takes no reset
    always_ff @(posedge i_clk) begin
      if (fill[i]) begin
        slot_set_r[i]      <= cand_set;
        slot_way_r[i]      <= cand_way;
        slot_window_r[i]   <= {1'b0, cand_way} < cmd_r.car_ways;
        slot_want_row_r[i] <= range_rows_r && !row_valid;
      end else if (take_entry[i]) begin
        slot_want_row_r[i] <= 1'b0;
      end

      // Follow the skip of the way, which the decision reads a cycle late. No way starts being
      // skipped during a maintenance walk, so a way found open stays open until its operation.
      slot_skip_r[i] <= skip_mask[slot_way_r[i]];

      // Find the window line of the way early, to keep its hash off the decision
      if (slot_state_r[i] == SLOT_HOLD) begin
        slot_preset_addr_r[i] <= preset_addr;
      end

      if (take_entry[i]) begin
        slot_entry_r[i]    <= wres_r.entry;
        slot_line_r[i]     <= res_line;
        slot_dirty_r[i]    <= wres_r.dirty;
        slot_err_r[i]      <= wres_r.kind == WRES_ERROR;
        slot_in_range_r[i] <= res_in_range;
        slot_part_hit_r[i] <= res_part_hit;
      end

      if (back_off[i]) begin
        slot_count_r[i] <= WALK_BACKOFF_W'(WALK_BACKOFF - 1);
      end else if (slot_state_r[i] inside {SLOT_BACKOFF, SLOT_ACT_BACKOFF}) begin
        slot_count_r[i] <= slot_count_r[i] - 1'b1;
      end

      if (slot_state_r[i] == SLOT_HOLD) begin
        slot_op_r[i] <= WOP_INSPECT;
      end else if (slot_state_r[i] == SLOT_DECIDE) begin
        slot_writeback_r[i] <= act_writeback;
        slot_op_r[i]        <= act ? act_op : WOP_PRESET;
        slot_addr_r[i]      <= act ? slot_line_r[i] : slot_preset_addr_r[i];
        slot_preset_r[i]    <= act && preset;
      end else if (to_preset[i]) begin
        slot_op_r[i]     <= WOP_PRESET;
        slot_addr_r[i]   <= slot_preset_addr_r[i];
        slot_preset_r[i] <= 1'b0;
      end
    end

    // Offer the slot's operation from its registers
    assign walk_op[i].kind = slot_op_r[i];
    assign walk_op[i].hold = WALK_HOLD_W'(i);
    assign walk_op[i].set = slot_set_r[i];
    assign walk_op[i].way = slot_way_r[i];
    assign walk_op[i].writeback = slot_writeback_r[i];
    assign walk_op[i].entry = slot_entry_r[i];
    assign walk_op[i].addr = slot_addr_r[i];
    assign walk_op[i].part = cmd_r.car_part;

    // Drive the hold
    assign walk_owned[i] = !slot_free[i];
    assign o_hold_valid[i] = slot_state_r[i] != SLOT_IDLE;
    assign o_hold_set[i] = slot_set_r[i];
    assign o_hold_way[i] = slot_way_r[i];
    assign o_hold_addr_valid[i] = slot_state_r[i] inside {SLOT_ACT_HOLD, SLOT_ACT, SLOT_ACT_WAIT,
                                                          SLOT_ACT_BACKOFF, SLOT_WB_WAIT};
    assign o_hold_addr[i] = slot_addr_r[i];
  end

  // Poisoned-line slots
  pt_walk_poison u_poison (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_read_grant     (i_read_grant),
    .i_read_release   (i_read_release),
    .i_read_done      (i_read_done),
    .i_poison_valid   (i_poison_valid),
    .i_poison         (i_poison),
    .o_read_hold      (o_read_hold),
    .i_walk_owned     (walk_owned),
    .i_walk_set       (slot_set_r),
    .i_walk_way       (slot_way_r),
    .o_owned          (poison_owned),
    .o_hold_valid     (o_hold_valid[WALK_HOLDS-1:WALK_SLOTS]),
    .o_hold_set       (o_hold_set[WALK_HOLDS-1:WALK_SLOTS]),
    .o_hold_way       (o_hold_way[WALK_HOLDS-1:WALK_SLOTS]),
    .o_hold_addr_valid(o_hold_addr_valid[WALK_HOLDS-1:WALK_SLOTS]),
    .o_hold_addr      (o_hold_addr[WALK_HOLDS-1:WALK_SLOTS]),
    .o_ready          (poison_ready),
    .o_ready_nxt      (poison_ready_nxt),
    .o_op             (poison_op),
    .i_issue          (poison_issue),
    .i_wres_valid     (wres_valid_r && !walk_result),
    .i_wres           (wres_r),
    .o_idle           (o_poison_idle)
  );

  // Pick and issue the operations
  pt_walk_issue u_issue (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_poison_ready    (poison_ready),
    .i_poison_ready_nxt(poison_ready_nxt),
    .i_poison_op       (poison_op),
    .o_poison_issue    (poison_issue),
    .i_walk_ready      (walk_ready),
    .i_walk_ready_nxt  (walk_ready_nxt),
    .i_walk_op         (walk_op),
    .o_walk_issue      (walk_issue),
    .o_walk_queued     (walk_queued),
    .o_wop_valid       (o_wop_valid),
    .i_wop_ready       (i_wop_ready),
    .o_wop             (o_wop)
  );

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == WALK_IDLE);

  a_status_flops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r == (phase_r != WALK_IDLE) && done_r == (phase_r == WALK_DONE));

  a_wop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wop_valid |-> o_hold_valid[o_wop.hold] && o_hold_set[o_wop.hold] == o_wop.set &&
      o_hold_way[o_wop.hold] == o_wop.way);

  a_wop_addr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wop_valid && o_wop.kind != WOP_INSPECT |->
      o_hold_addr_valid[o_wop.hold] && o_hold_addr[o_wop.hold] == o_wop.addr);

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_result |-> slot_state_r[res_slot] == SLOT_INSPECT_WAIT ||
      slot_state_r[res_slot] == SLOT_ACT_WAIT);

  // An error answer comes only to an inspection
  a_error_inspect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_result && wres_r.kind == WRES_ERROR |-> slot_state_r[res_slot] == SLOT_INSPECT_WAIT);

  // A line read out by a clean or an invalidation reaches the write-back buffer soon, which
  // holds a credit for it from P0 or P3. The wait is counted, because the simulator of the
  // top-level suite does not check a ##[0:N] delay.
  localparam int unsigned WB_WAIT_MAX = 64;

  for (genvar i = 0; i < WALK_SLOTS; i++) begin : g_wait
    logic [6:0] wb_wait_r;
    logic [7:0] tries_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || slot_state_r[i] != SLOT_WB_WAIT) wb_wait_r <= '0;
      else wb_wait_r <= wb_wait_r + 1'b1;
    end

    // Count busy and retry answers since the slot took its way
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || slot_state_r[i] == SLOT_IDLE) tries_r <= '0;
      else if (result_hit[i] && !(wres_r.kind inside {WRES_DONE, WRES_ERROR})) begin
        tries_r <= tries_r + 1'b1;
      end
    end

    a_wb_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_wait_r <= 7'(WB_WAIT_MAX));

    a_ready_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        walk_ready[i] == (slot_state_r[i] inside {SLOT_INSPECT, SLOT_ACT}));

    a_tries_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tries_r < 8'(WALK_TRIES_MAX));
  end

  // No way starts being skipped while a maintenance walk runs
  a_maint_locks_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != WALK_IDLE && cmd_r.kind == WCMD_MAINT |-> (skip_mask & ~$past(
      skip_mask
  )) == '0);

  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_push |-> !row_full);

  a_walk_quiet_outside_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != WALK_RUN |-> slots_idle && !walk_queued);

  for (genvar i = 0; i < WALK_HOLDS; i++) begin : g_unique_hold
    for (genvar j = i + 1; j < WALK_HOLDS; j++) begin : g_other
      a_hold_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_hold_valid[i] && o_hold_valid[j] && o_hold_set[i] == o_hold_set[j] &&
          o_hold_way[i] == o_hold_way[j]));
    end
  end

  // No maintenance operation acts on a way that is skipped in that cycle
  a_maint_open_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wop_valid && o_wop.hold < WALK_HOLD_W'(WALK_SLOTS) && cmd_r.kind == WCMD_MAINT &&
      o_wop.kind inside {WOP_CLEAN, WOP_INVAL} |-> !skip_mask[o_wop.way]);
`endif

endmodule
