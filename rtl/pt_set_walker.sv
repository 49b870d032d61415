// Set walker

module pt_set_walker
  import pt_pkg::*;
  import pt_walk_pkg::*;
#(
  parameter int unsigned SLICE_ID = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,

  // Command from the controller
  input  logic      i_start,
  input  walk_cmd_t i_cmd,
  output logic      o_busy,
  output logic      o_done,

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

  // Drain tracking in the slice
  input logic [NUM_MSHR-1:0] i_mshr_busy,
  input logic [NUM_MSHR-1:0] i_mshr_free,
  input logic                i_retq_empty,
  input logic [     WBB_W:0] i_wbb_count,
  input logic                i_wbb_pop,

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
  localparam slice_t OWN_SLICE = slice_t'(SLICE_ID);
  localparam int unsigned SLOT_W = $clog2(WALK_SLOTS);
  localparam int unsigned SPLIT_LO_W = LINE_ADDR_W / 2;
  localparam int unsigned SPLIT_HI_W = LINE_ADDR_W - SPLIT_LO_W;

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
  logic                             mem_ready_r;
  line_addr_t                       range_span_r;
  logic                             range_empty_r;
  line_addr_t                       window_last_r;
  logic         [     SPLIT_LO_W:0] span_lo_r;
  line_addr_t                       window_size_r;
  logic         [     SPLIT_LO_W:0] window_lo_r;
  logic         [     SPLIT_HI_W:0] span_hi;
  logic         [   SPLIT_HI_W-1:0] window_hi;
  line_addr_t                       range_lo_r;
  line_addr_t                       range_hi_r;
  set_t                             home_first_r;
  logic         [  SET_COUNT_W-1:0] home_count_r;
  logic                             range_rows_r;
  logic         [WALK_SETTLE_W-1:0] settle_r;
  logic         [     NUM_MSHR-1:0] mshr_wait_r;
  logic         [  WBB_COUNT_W-1:0] wbb_wait_r;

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
  sct_row_t                         row_head;
  logic                             row_full;
  logic                             row_push;
  logic                             row_pop;
  sct_slot_t                        dest_ptr;
  set_t                             dest_offset;
  logic                             dest_usable;
  logic                             dest_step;
  logic                             cand_valid;
  set_t                             cand_set;
  way_t                             cand_way;
  logic                             cand_conflict;
  logic                             alloc;
  logic         [   WALK_SLOTS-1:0] slot_free;
  logic         [       SLOT_W-1:0] free_index;
  logic                             free_any;
  logic                             slots_idle;

  // Way slots
  slot_state_e  [   WALK_SLOTS-1:0] slot_state_r;
  set_t         [   WALK_SLOTS-1:0] slot_set_r;
  way_t         [   WALK_SLOTS-1:0] slot_way_r;
  victim_info_t [   WALK_SLOTS-1:0] slot_entry_r;
  line_addr_t   [   WALK_SLOTS-1:0] slot_line_r;
  logic         [   WALK_SLOTS-1:0] slot_dirty_r;
  wop_kind_e    [   WALK_SLOTS-1:0] slot_op_r;
  logic         [   WALK_SLOTS-1:0] slot_writeback_r;
  line_addr_t   [   WALK_SLOTS-1:0] slot_addr_r;
  logic         [   WALK_SLOTS-1:0] slot_preset_r;
  line_addr_t   [   WALK_SLOTS-1:0] slot_preset_addr_r;
  logic         [   WALK_SLOTS-1:0] slot_want_row_r;
  backoff_t     [   WALK_SLOTS-1:0] slot_count_r;

  // Poisoned-line slots
  logic         [ POISON_SLOTS-1:0] poison_owned;
  logic         [ POISON_SLOTS-1:0] poison_ready;
  walk_op_t     [ POISON_SLOTS-1:0] poison_op;
  poison_idx_t                      poison_issue_slot;
  logic         [   WALK_SLOTS-1:0] walk_owned;
  logic                             walk_result;

  // Issue and results
  logic         [   WALK_HOLDS-1:0] slot_ready;
  logic         [  WALK_HOLD_W-1:0] grant_index;
  logic                             grant_any;
  logic                             grant_poison;
  logic                             issue;
  logic                             wop_valid_r;
  walk_op_t                         wop_r;
  walk_op_t                         wop_nxt;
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
        start_way_lo = cmd_r.car_ways;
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
            start_skip   = (cmd_r.slice != OWN_SLICE) || ({1'b0, cmd_r.way} < cmd_r.car_ways);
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

  assign start_ways_none = start_way_lo > {1'b0, start_way_hi};

  // Pick the next (set, way) to inspect: retained-copy destinations first, then home sets
  assign dest_ptr = row_head[dest_slot_r];
  assign dest_offset = dest_ptr.dest - home_first_r;
  assign dest_usable = dest_ptr.valid && (dest_ptr.count != '0) &&
      (SET_COUNT_W'(dest_offset) >= home_count_r);

  always_comb begin
    if (row_valid) begin
      cand_valid = dest_usable;
      cand_set   = dest_ptr.dest;
      cand_way   = dest_way_r;
    end else begin
      cand_valid = gen_left_r != '0;
      cand_set   = gen_set_r;
      cand_way   = gen_way_r;
    end
  end

  always_comb begin
    cand_conflict = 1'b0;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      slot_free[i] = slot_state_r[i] == SLOT_IDLE;
      if (!slot_free[i] && slot_set_r[i] == cand_set && slot_way_r[i] == cand_way) begin
        cand_conflict = 1'b1;
      end
    end
    for (int i = 0; i < POISON_SLOTS; i++) begin
      if (poison_owned[i] && o_hold_set[WALK_SLOTS+i] == cand_set &&
          o_hold_way[WALK_SLOTS+i] == cand_way) begin
        cand_conflict = 1'b1;
      end
    end
  end

  assign slots_idle = &slot_free;

  pt_find_first #(
    .N(WALK_SLOTS)
  ) u_free (
    .i_bits (slot_free),
    .o_index(free_index),
    .o_any  (free_any)
  );

  assign alloc     = (phase_r == WALK_RUN) && cand_valid && free_any && !cand_conflict;
  assign dest_step = row_valid && (!dest_usable || (alloc && dest_way_r == way_hi_r));
  assign row_pop   = dest_step && (dest_slot_r == SCT_SLOT_W'(SCT_K - 1));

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
    end else begin
      if (alloc && !row_valid) begin
        if (gen_way_r == way_hi_r) begin
          gen_way_r  <= way_lo_r;
          gen_set_r  <= gen_set_r + 1'b1;
          gen_left_r <= gen_left_r - 1'b1;
        end else begin
          gen_way_r <= gen_way_r + 1'b1;
        end
      end

      if (dest_step) begin
        dest_slot_r <= dest_slot_r + 1'b1;
        dest_way_r  <= way_lo_r;
      end else if (alloc && row_valid) begin
        dest_way_r <= dest_way_r + 1'b1;
      end

      if (row_push) begin
        last_row_set_r   <= slot_set_r[wres_r.hold[SLOT_W-1:0]];
        last_row_valid_r <= 1'b1;
      end
    end
  end

  // Keep the SCT row of each covered set of a range, once per set
  assign walk_result = wres_valid_r && (wres_r.hold < WALK_HOLD_W'(WALK_SLOTS));

  always_comb begin
    row_push = 1'b0;
    if (walk_result && wres_r.kind == WRES_DONE && slot_want_row_r[wres_r.hold[SLOT_W-1:0]] &&
        slot_state_r[wres_r.hold[SLOT_W-1:0]] == SLOT_INSPECT_WAIT) begin
      row_push = !last_row_valid_r || (last_row_set_r != slot_set_r[wres_r.hold[SLOT_W-1:0]]);
      row_push = row_push && (wres_r.sct[0].valid || wres_r.sct[1].valid ||
          wres_r.sct[2].valid || wres_r.sct[3].valid);
    end
  end

  pt_fifo #(
    .WIDTH($bits(sct_row_t)),
    .DEPTH(WALK_SLOTS)
  ) u_rows (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (row_push),
    .i_data (wres_r.sct),
    .i_pop  (row_pop),
    .o_data (row_head),
    .o_valid(row_valid),
    .o_full (row_full)
  );

  // Sequence the command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= WALK_IDLE;
      cmd_r         <= '0;
      mem_ready_r   <= 1'b0;
      range_span_r  <= '0;
      range_empty_r <= 1'b0;
      window_last_r <= '0;
      span_lo_r     <= '0;
      window_size_r <= '0;
      window_lo_r   <= '0;
      way_lo_r      <= '0;
      way_hi_r      <= '0;
      range_lo_r    <= '0;
      range_hi_r    <= '0;
      home_first_r  <= '0;
      home_count_r  <= '0;
      range_rows_r  <= 1'b0;
      settle_r      <= '0;
      mshr_wait_r   <= '0;
      wbb_wait_r    <= '0;
    end else begin
      mshr_wait_r <= mshr_wait_r & ~i_mshr_free;

      unique case (phase_r)
        WALK_IDLE: begin
          if (i_start) begin
            cmd_r       <= i_cmd;
            mem_ready_r <= i_mem_ready;
            settle_r    <= WALK_SETTLE_W'(WALK_START_SETTLE);
            mshr_wait_r <= i_mshr_busy & ~i_mshr_free;
            phase_r     <= WALK_SETTLE_IN;
          end
        end

        // Decode the bounds over the settle cycles, so no adder follows the command input. The
        // wide sums are split into halves a cycle apart, the carry registered between them.
        WALK_SETTLE_IN: begin
          settle_r <= settle_r - 1'b1;
          span_lo_r <= {1'b0, cmd_r.last[SPLIT_LO_W-1:0]} - {1'b0, cmd_r.start[SPLIT_LO_W-1:0]};
          range_span_r <= {span_hi[SPLIT_HI_W-1:0], span_lo_r[SPLIT_LO_W-1:0]};
          range_empty_r <= span_hi[SPLIT_HI_W];
          window_size_r <= car_lines(cmd_r.car_ways, cmd_r.slices_log2) - 1'b1;
          window_lo_r <= {1'b0, cmd_r.car_base[SPLIT_LO_W-1:0]} +
              {1'b0, window_size_r[SPLIT_LO_W-1:0]};
          window_last_r <= {window_hi, window_lo_r[SPLIT_LO_W-1:0]};
          way_lo_r <= start_way_lo[WAY_W-1:0];
          way_hi_r <= start_way_hi;
          range_lo_r <= (cmd_r.kind == WCMD_CAR_ENTER) ? cmd_r.car_base : cmd_r.start;
          range_hi_r <= (cmd_r.kind == WCMD_CAR_ENTER) ? window_last_r : cmd_r.last;
          home_first_r <= addr_set(cmd_r.start);
          home_count_r <= start_count;
          range_rows_r  <= (cmd_r.kind == WCMD_MAINT) && (cmd_r.scope == MSCOPE_RANGE) &&
              !range_all && !range_empty_r;
          if (settle_r == '0) begin
            phase_r <= start_skip ? WALK_DONE : WALK_DRAIN_IN;
          end
        end

        WALK_DRAIN_IN: begin
          if (mshr_wait_r == '0 && i_retq_empty) begin
            phase_r <= WALK_RUN;
          end
        end

        WALK_RUN: begin
          if (gen_left_r == '0 && !row_valid && slots_idle) begin
            settle_r <= WALK_SETTLE_W'(WALK_END_SETTLE);
            phase_r  <= WALK_SETTLE_OUT;
          end
        end

        // Write-backs leave the data array a few cycles after their result, so the count is
        // taken only once the last of them has reached the write-back buffer.
        WALK_SETTLE_OUT: begin
          settle_r <= settle_r - 1'b1;
          if (settle_r == '0) begin
            wbb_wait_r <= i_wbb_count - WBB_COUNT_W'(i_wbb_pop);
            phase_r    <= WALK_DRAIN_OUT;
          end
        end

        WALK_DRAIN_OUT: begin
          if (wbb_wait_r == '0) begin
            phase_r <= WALK_DONE;
          end else if (i_wbb_pop) begin
            wbb_wait_r <= wbb_wait_r - 1'b1;
          end
        end

        WALK_DONE: phase_r <= WALK_IDLE;

        default: phase_r <= WALK_IDLE;
      endcase
    end
  end

  // Upper halves of the split sums
  assign span_hi = {1'b0, cmd_r.last[LINE_ADDR_W-1:SPLIT_LO_W]} -
      {1'b0, cmd_r.start[LINE_ADDR_W-1:SPLIT_LO_W]} - (SPLIT_HI_W + 1)'(span_lo_r[SPLIT_LO_W]);
  assign window_hi = cmd_r.car_base[LINE_ADDR_W-1:SPLIT_LO_W] +
      window_size_r[LINE_ADDR_W-1:SPLIT_LO_W] + SPLIT_HI_W'(window_lo_r[SPLIT_LO_W]);

  assign o_busy = phase_r != WALK_IDLE;
  assign o_done = phase_r == WALK_DONE;

  // Way slots
  for (genvar i = 0; i < WALK_SLOTS; i++) begin : g_slot
    line_addr_t line;
    logic       in_range;
    logic       locked;
    logic       scope_hit;
    logic       act;
    logic       preset;
    wop_kind_e  act_op;
    logic       act_writeback;
    line_addr_t preset_addr;

    // Decide from the inspected entry
    assign line = slot_line_r[i];
    assign in_range = (line >= range_lo_r) && (line <= range_hi_r);
    assign locked = {1'b0, slot_way_r[i]} < cmd_r.car_ways;
    assign preset_addr = car_line(
        cmd_r.car_base, slot_way_r[i], slot_set_r[i], OWN_SLICE, cmd_r.slices_log2
    );

    always_comb begin
      unique case (cmd_r.scope)
        MSCOPE_RANGE: scope_hit = in_range;
        MSCOPE_PART:  scope_hit = slot_entry_r[i].part == cmd_r.part;
        default:      scope_hit = 1'b1;
      endcase
    end

    always_comb begin
      act           = 1'b0;
      preset        = 1'b0;
      act_op        = WOP_INVAL;
      act_writeback = cmd_r.writeback;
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
        WCMD_CAR_ENTER: begin
          act_writeback = mem_ready_r;
          act           = slot_entry_r[i].valid && (locked || in_range);
          preset        = locked;
        end
        default: act = slot_entry_r[i].valid;
      endcase
    end

    assign result_hit[i] = walk_result && (wres_r.hold == WALK_HOLD_W'(i));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_state_r[i]       <= SLOT_IDLE;
        slot_set_r[i]         <= '0;
        slot_way_r[i]         <= '0;
        slot_entry_r[i]       <= '0;
        slot_line_r[i]        <= '0;
        slot_dirty_r[i]       <= 1'b0;
        slot_op_r[i]          <= WOP_INSPECT;
        slot_writeback_r[i]   <= 1'b0;
        slot_addr_r[i]        <= '0;
        slot_preset_r[i]      <= 1'b0;
        slot_preset_addr_r[i] <= '0;
        slot_want_row_r[i]    <= 1'b0;
        slot_count_r[i]       <= '0;
      end else begin
        unique case (slot_state_r[i])
          SLOT_IDLE: begin
            if (alloc && free_index == SLOT_W'(i)) begin
              slot_state_r[i]    <= SLOT_HOLD;
              slot_set_r[i]      <= cand_set;
              slot_way_r[i]      <= cand_way;
              slot_want_row_r[i] <= range_rows_r && !row_valid;
            end
          end

          // Find the window line of the way early, to keep its hash off the decision
          SLOT_HOLD: begin
            slot_state_r[i]       <= SLOT_INSPECT;
            slot_preset_addr_r[i] <= preset_addr;
          end

          SLOT_INSPECT: begin
            if (issue && grant_index == WALK_HOLD_W'(i)) begin
              slot_state_r[i] <= SLOT_INSPECT_WAIT;
            end
          end

          SLOT_INSPECT_WAIT: begin
            if (result_hit[i]) begin
              if (wres_r.kind == WRES_DONE) begin
                slot_state_r[i] <= SLOT_DECIDE;
                slot_entry_r[i] <= wres_r.entry;
                slot_line_r[i] <= entry_line(
                    wres_r.tag, slot_set_r[i], wres_r.entry.retained, wres_r.entry.src_set
                );
                slot_dirty_r[i] <= wres_r.dirty;
                slot_want_row_r[i] <= 1'b0;
              end else begin
                slot_state_r[i] <= SLOT_BACKOFF;
                slot_count_r[i] <= WALK_BACKOFF_W'(WALK_BACKOFF - 1);
              end
            end
          end

          SLOT_DECIDE: begin
            slot_writeback_r[i] <= act_writeback;
            if (act) begin
              slot_state_r[i]  <= SLOT_ACT_HOLD;
              slot_op_r[i]     <= act_op;
              slot_addr_r[i]   <= line;
              slot_preset_r[i] <= preset;
            end else if (preset) begin
              slot_state_r[i]  <= SLOT_ACT_HOLD;
              slot_op_r[i]     <= WOP_PRESET;
              slot_addr_r[i]   <= slot_preset_addr_r[i];
              slot_preset_r[i] <= 1'b0;
            end else begin
              slot_state_r[i] <= SLOT_IDLE;
            end
          end

          SLOT_ACT_HOLD: slot_state_r[i] <= SLOT_ACT;

          SLOT_ACT: begin
            if (issue && grant_index == WALK_HOLD_W'(i)) begin
              slot_state_r[i] <= SLOT_ACT_WAIT;
            end
          end

          // An invalidated line that was read out stays held until the write-back buffer
          // shows it, because until then no other compare of the hazard CAM sees it
          SLOT_ACT_WAIT: begin
            if (result_hit[i]) begin
              if (wres_r.kind == WRES_DONE && wres_r.readout && slot_op_r[i] == WOP_INVAL) begin
                slot_state_r[i] <= SLOT_WB_WAIT;
              end else if (wres_r.kind == WRES_DONE) begin
                if (slot_preset_r[i]) begin
                  slot_state_r[i]  <= SLOT_ACT_HOLD;
                  slot_op_r[i]     <= WOP_PRESET;
                  slot_addr_r[i]   <= slot_preset_addr_r[i];
                  slot_preset_r[i] <= 1'b0;
                end else begin
                  slot_state_r[i] <= SLOT_IDLE;
                end
              end else if (wres_r.kind == WRES_BUSY && slot_op_r[i] != WOP_PRESET) begin
                // The line has a miss in flight: let it finish, then look at the way again.
                slot_state_r[i]  <= SLOT_BACKOFF;
                slot_preset_r[i] <= 1'b0;
                slot_count_r[i]  <= WALK_BACKOFF_W'(WALK_BACKOFF - 1);
              end else begin
                slot_state_r[i] <= SLOT_ACT_BACKOFF;
                slot_count_r[i] <= WALK_BACKOFF_W'(WALK_BACKOFF - 1);
              end
            end
          end

          SLOT_WB_WAIT: begin
            if (wb_push_valid_r && wb_push_addr_r == slot_addr_r[i]) begin
              if (slot_preset_r[i]) begin
                slot_state_r[i]  <= SLOT_ACT_HOLD;
                slot_op_r[i]     <= WOP_PRESET;
                slot_addr_r[i]   <= slot_preset_addr_r[i];
                slot_preset_r[i] <= 1'b0;
              end else begin
                slot_state_r[i] <= SLOT_IDLE;
              end
            end
          end

          SLOT_ACT_BACKOFF: begin
            slot_count_r[i] <= slot_count_r[i] - 1'b1;
            if (slot_count_r[i] == '0) begin
              slot_state_r[i] <= SLOT_ACT;
            end
          end

          SLOT_BACKOFF: begin
            slot_count_r[i] <= slot_count_r[i] - 1'b1;
            if (slot_count_r[i] == '0) begin
              slot_state_r[i] <= SLOT_HOLD;
            end
          end

          default: slot_state_r[i] <= SLOT_IDLE;
        endcase
      end
    end

    // Drive the hold
    assign walk_owned[i] = !slot_free[i];
    assign slot_ready[i] = (slot_state_r[i] == SLOT_INSPECT) || (slot_state_r[i] == SLOT_ACT);
    assign o_hold_valid[i] = (slot_state_r[i] != SLOT_IDLE) && (slot_state_r[i] != SLOT_BACKOFF);
    assign o_hold_set[i] = slot_set_r[i];
    assign o_hold_way[i] = slot_way_r[i];
    assign o_hold_addr_valid[i] = (slot_state_r[i] == SLOT_ACT_HOLD) ||
        (slot_state_r[i] == SLOT_ACT) || (slot_state_r[i] == SLOT_ACT_WAIT) ||
        (slot_state_r[i] == SLOT_ACT_BACKOFF) || (slot_state_r[i] == SLOT_WB_WAIT);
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
    .i_wb_push_valid  (wb_push_valid_r),
    .i_wb_push_addr   (wb_push_addr_r),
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
    .o_op             (poison_op),
    .i_issue          (issue && grant_poison),
    .i_issue_slot     (poison_issue_slot),
    .i_wres_valid     (wres_valid_r && !walk_result),
    .i_wres           (wres_r),
    .o_idle           (o_poison_idle)
  );

  assign slot_ready[WALK_HOLDS-1:WALK_SLOTS] = poison_ready;

  // Pick the slot whose operation goes out next
  pt_find_first #(
    .N(WALK_HOLDS)
  ) u_grant (
    .i_bits (slot_ready),
    .o_index(grant_index),
    .o_any  (grant_any)
  );

  assign issue             = grant_any && (!wop_valid_r || i_wop_ready);

  assign grant_poison      = grant_index >= WALK_HOLD_W'(WALK_SLOTS);
  assign poison_issue_slot = POISON_IDX_W'(grant_index - WALK_HOLD_W'(WALK_SLOTS));

  always_comb begin
    logic [SLOT_W-1:0] slot;
    slot         = grant_index[SLOT_W-1:0];
    wop_nxt      = '0;
    wop_nxt.hold = grant_index;
    wop_nxt.set  = slot_set_r[slot];
    wop_nxt.way  = slot_way_r[slot];
    wop_nxt.part = cmd_r.car_part;
    if (grant_poison) begin
      for (int k = 0; k < POISON_SLOTS; k++) begin
        if (poison_issue_slot == POISON_IDX_W'(k)) wop_nxt = poison_op[k];
      end
    end else if (slot_state_r[slot] == SLOT_INSPECT) begin
      wop_nxt.kind = WOP_INSPECT;
    end else begin
      wop_nxt.kind      = slot_op_r[slot];
      wop_nxt.writeback = slot_writeback_r[slot];
      wop_nxt.entry     = slot_entry_r[slot];
      wop_nxt.addr      = slot_addr_r[slot];
    end
  end

  // Register the operation offered to the slice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wop_valid_r <= 1'b0;
      wop_r       <= '0;
    end else if (issue) begin
      wop_valid_r <= 1'b1;
      wop_r       <= wop_nxt;
    end else if (i_wop_ready) begin
      wop_valid_r <= 1'b0;
    end
  end

  assign o_wop_valid = wop_valid_r;
  assign o_wop       = wop_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == WALK_IDLE);

  a_wop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wop_valid && !i_wop_ready |=> o_wop_valid && $stable(
      o_wop
  ));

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
      walk_result |-> slot_state_r[wres_r.hold[SLOT_W-1:0]] == SLOT_INSPECT_WAIT ||
      slot_state_r[wres_r.hold[SLOT_W-1:0]] == SLOT_ACT_WAIT);

  // A line read out by an invalidation reaches the write-back buffer soon, which holds a
  // credit for it from P0. The wait is counted, because the simulator of the top-level suite
  // does not check a ##[0:N] delay.
  localparam int unsigned WB_WAIT_MAX = 64;

  for (genvar i = 0; i < WALK_SLOTS; i++) begin : g_wb_wait
    logic [6:0] wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || slot_state_r[i] != SLOT_WB_WAIT) wait_r <= '0;
      else wait_r <= wait_r + 1'b1;
    end

    a_wb_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r <= 7'(WB_WAIT_MAX));
  end

  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_push |-> !row_full);

  a_walk_quiet_outside_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != WALK_RUN |-> slots_idle &&
      !(o_wop_valid && o_wop.hold < WALK_HOLD_W'(WALK_SLOTS)));

  for (genvar i = 0; i < WALK_HOLDS; i++) begin : g_unique_hold
    for (genvar j = i + 1; j < WALK_HOLDS; j++) begin : g_other
      a_hold_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_hold_valid[i] && o_hold_valid[j] && o_hold_set[i] == o_hold_set[j] &&
          o_hold_way[i] == o_hold_way[j]));
    end
  end
`endif

endmodule
