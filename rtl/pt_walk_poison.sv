// Poisoned-line invalidation slots of the set walker

module pt_walk_poison
  import pt_pkg::*;
  import pt_walk_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Reads for requesters in the slice, and the lines they found poisoned
  input  logic        i_read_grant,
  input  logic        i_read_release,
  input  logic        i_read_done,
  input  logic        i_poison_valid,
  input  poison_rep_t i_poison,
  output logic        o_read_hold,

  // Lines entering the write-back buffer
  input logic       i_wb_push_valid,
  input line_addr_t i_wb_push_addr,

  // Ways owned by the walk's own slots
  input logic [WALK_SLOTS-1:0] i_walk_owned,
  input set_t [WALK_SLOTS-1:0] i_walk_set,
  input way_t [WALK_SLOTS-1:0] i_walk_way,

  // Ways and lines held, and ways owned
  output logic       [POISON_SLOTS-1:0] o_owned,
  output logic       [POISON_SLOTS-1:0] o_hold_valid,
  output set_t       [POISON_SLOTS-1:0] o_hold_set,
  output way_t       [POISON_SLOTS-1:0] o_hold_way,
  output logic       [POISON_SLOTS-1:0] o_hold_addr_valid,
  output line_addr_t [POISON_SLOTS-1:0] o_hold_addr,

  // Operations offered, the one issued, and results
  output logic        [POISON_SLOTS-1:0] o_ready,
  output walk_op_t    [POISON_SLOTS-1:0] o_op,
  input  logic                           i_issue,
  input  poison_idx_t                    i_issue_slot,
  input  logic                           i_wres_valid,
  // The SCT row of a result serves the walk only
  /* verilator lint_off UNUSEDSIGNAL */
  input  walk_res_t                      i_wres,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic o_idle
);

  poison_state_e [POISON_SLOTS-1:0]      state_r;
  set_t          [POISON_SLOTS-1:0]      set_r;
  way_t          [POISON_SLOTS-1:0]      way_r;
  line_addr_t    [POISON_SLOTS-1:0]      addr_r;
  victim_info_t  [POISON_SLOTS-1:0]      entry_r;
  tag_t          [POISON_SLOTS-1:0]      tag_r;
  logic          [POISON_SLOTS-1:0]      dirty_r;
  backoff_t      [POISON_SLOTS-1:0]      count_r;

  logic          [POISON_SLOTS-1:0]      slot_idle;
  logic          [POISON_SLOTS-1:0]      slot_waiting;
  logic          [POISON_SLOTS-1:0]      slot_same;
  logic          [POISON_SLOTS-1:0]      slot_clear;
  logic          [POISON_SLOTS-1:0]      slot_done;
  logic          [POISON_SLOTS-1:0]      result_hit;
  logic          [POISON_SLOTS-1:0]      wb_arrived;
  logic          [POISON_SLOTS-1:0]      answer;
  logic          [POISON_SLOTS-1:0]      guard_issue;
  logic          [POISON_SLOTS-1:0][1:0] skip_r;
  poison_idx_t                           free_index;
  logic                                  free_any;
  logic                                  duplicate;
  logic                                  alloc;
  poison_count_t                         room_r;
  poison_count_t                         room_up;
  poison_count_t                         room_down;

  // Take a new report into the lowest idle slot, unless a slot already has its line
  always_comb begin
    for (int i = 0; i < POISON_SLOTS; i++) begin
      slot_idle[i] = state_r[i] == POISON_IDLE;
      slot_waiting[i] = state_r[i] == POISON_WAIT;
      slot_same[i]    = !slot_idle[i] && set_r[i] == i_poison.set && way_r[i] == i_poison.way &&
          addr_r[i] == i_poison.addr;
    end
  end

  pt_find_first #(
    .N(POISON_SLOTS)
  ) u_free (
    .i_bits (slot_idle),
    .o_index(free_index),
    .o_any  (free_any)
  );

  assign duplicate = |slot_same;
  assign alloc     = i_poison_valid && !duplicate;

  // A slot takes its way only when no other slot owns it. Of two waiting slots on one way,
  // the lower goes first.
  always_comb begin
    for (int i = 0; i < POISON_SLOTS; i++) begin
      slot_clear[i] = 1'b1;
      for (int w = 0; w < WALK_SLOTS; w++) begin
        if (i_walk_owned[w] && i_walk_set[w] == set_r[i] && i_walk_way[w] == way_r[i]) begin
          slot_clear[i] = 1'b0;
        end
      end
      for (int j = 0; j < POISON_SLOTS; j++) begin
        if (j != i && !slot_idle[j] && set_r[j] == set_r[i] && way_r[j] == way_r[i] &&
            (!slot_waiting[j] || j < i)) begin
          slot_clear[i] = 1'b0;
        end
      end
    end
  end

  // Sequence each slot: wait for its way, hold it, inspect, then invalidate a clean copy of
  // the line with write-back, so that a write that races in is never lost
  for (genvar i = 0; i < POISON_SLOTS; i++) begin : g_slot
    line_addr_t line;
    logic       act;

    assign result_hit[i] = i_wres_valid && (i_wres.hold == WALK_HOLD_W'(WALK_SLOTS + i));
    assign answer[i] = result_hit[i] && (skip_r[i] == '0);
    assign guard_issue[i] = i_issue && i_issue_slot == POISON_IDX_W'(i) &&
        (state_r[i] inside {POISON_GUARD1, POISON_GUARD2});

    // Count the answers of guard inspections still due, which are dropped
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        skip_r[i] <= '0;
      end else begin
        skip_r[i] <= skip_r[i] + 2'(guard_issue[i]) - 2'(result_hit[i] && (skip_r[i] != '0));
      end
    end
    assign line = entry_line(tag_r[i], set_r[i], entry_r[i].retained, entry_r[i].src_set);
    assign act  = entry_r[i].valid && (line == addr_r[i]) && !dirty_r[i];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[i] <= POISON_IDLE;
        set_r[i]   <= '0;
        way_r[i]   <= '0;
        addr_r[i]  <= '0;
        entry_r[i] <= '0;
        tag_r[i]   <= '0;
        dirty_r[i] <= 1'b0;
        count_r[i] <= '0;
      end else begin
        unique case (state_r[i])
          POISON_IDLE: begin
            if (alloc && free_index == POISON_IDX_W'(i)) begin
              state_r[i] <= POISON_WAIT;
              set_r[i]   <= i_poison.set;
              way_r[i]   <= i_poison.way;
              addr_r[i]  <= i_poison.addr;
            end
          end

          POISON_WAIT: begin
            if (slot_clear[i]) state_r[i] <= POISON_HOLD;
          end

          POISON_HOLD: state_r[i] <= POISON_INSPECT;

          POISON_INSPECT: begin
            if (i_issue && i_issue_slot == POISON_IDX_W'(i)) state_r[i] <= POISON_INSPECT_WAIT;
          end

          // A reserved way is about to be replaced, which removes the line as well
          POISON_INSPECT_WAIT: begin
            if (answer[i]) begin
              entry_r[i] <= i_wres.entry;
              tag_r[i]   <= i_wres.tag;
              dirty_r[i] <= i_wres.dirty;
              state_r[i] <= (i_wres.kind == WRES_DONE) ? POISON_DECIDE : POISON_IDLE;
            end
          end

          POISON_DECIDE: state_r[i] <= act ? POISON_GUARD1 : POISON_IDLE;

          // Send two inspections right before the invalidation, so that the passes ahead of
          // it in P2 and P3 are no requests of the line. A request of the line replays on the
          // hold, but the invalidation would still answer busy, again and again while the
          // replays keep coming.
          POISON_GUARD1: begin
            if (i_issue && i_issue_slot == POISON_IDX_W'(i)) state_r[i] <= POISON_GUARD2;
          end

          POISON_GUARD2: begin
            if (i_issue && i_issue_slot == POISON_IDX_W'(i)) state_r[i] <= POISON_INVAL;
          end

          POISON_INVAL: begin
            if (i_issue && i_issue_slot == POISON_IDX_W'(i)) state_r[i] <= POISON_INVAL_WAIT;
          end

          // A busy line may have taken a write from a probe, so it is inspected again. A line
          // read out stays held until the write-back buffer shows it.
          POISON_INVAL_WAIT: begin
            if (answer[i]) begin
              if (i_wres.kind == WRES_DONE) begin
                state_r[i] <= i_wres.readout ? POISON_WB_WAIT : POISON_IDLE;
              end else begin
                state_r[i] <= POISON_BACKOFF;
                count_r[i] <= WALK_BACKOFF_W'(WALK_BACKOFF - 1);
              end
            end
          end

          POISON_BACKOFF: begin
            count_r[i] <= count_r[i] - 1'b1;
            if (count_r[i] == '0) state_r[i] <= POISON_INSPECT;
          end

          POISON_WB_WAIT: begin
            if (wb_arrived[i]) state_r[i] <= POISON_IDLE;
          end

          default: state_r[i] <= POISON_IDLE;
        endcase
      end
    end

    assign wb_arrived[i] = i_wb_push_valid && (i_wb_push_addr == addr_r[i]);

    always_comb begin
      unique case (state_r[i])
        POISON_DECIDE: slot_done[i] = !act;
        POISON_INSPECT_WAIT: slot_done[i] = answer[i] && (i_wres.kind != WRES_DONE);
        POISON_INVAL_WAIT:
        slot_done[i] = answer[i] && (i_wres.kind == WRES_DONE) && !i_wres.readout;
        POISON_WB_WAIT: slot_done[i] = wb_arrived[i];
        default: slot_done[i] = 1'b0;
      endcase
    end

    // Hold the line from the report on, and the way once no other slot owns it
    assign o_owned[i] = !slot_idle[i];
    assign o_hold_valid[i] = !slot_idle[i] && !slot_waiting[i];
    assign o_hold_set[i] = set_r[i];
    assign o_hold_way[i] = way_r[i];
    assign o_hold_addr_valid[i] = !slot_idle[i];
    assign o_hold_addr[i] = addr_r[i];

    // Offer the inspection or the invalidation
    assign o_ready[i] = state_r[i] inside {POISON_INSPECT, POISON_GUARD1, POISON_GUARD2,
                                           POISON_INVAL};

    always_comb begin
      o_op[i]           = '0;
      o_op[i].kind      = (state_r[i] == POISON_INVAL) ? WOP_INVAL : WOP_INSPECT;
      o_op[i].hold      = WALK_HOLD_W'(WALK_SLOTS + i);
      o_op[i].set       = set_r[i];
      o_op[i].way       = way_r[i];
      o_op[i].writeback = 1'b1;
      o_op[i].entry     = entry_r[i];
      o_op[i].addr      = addr_r[i];
    end
  end

  // Count the room for reports: idle slots less the reads that may still bring one. A read
  // counts from its grant until it is released at P3 or its data is done. Grants and
  // releases arrive a cycle late, so a grant seen now is taken off the room at once.
  always_comb begin
    room_up   = poison_count_t'(i_read_release) + poison_count_t'(i_read_done && !alloc);
    room_down = poison_count_t'(i_read_grant);
    for (int i = 0; i < POISON_SLOTS; i++) room_up += poison_count_t'(slot_done[i]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= poison_count_t'(POISON_SLOTS);
    end else begin
      room_r <= room_r + room_up - room_down;
    end
  end

  assign o_read_hold = (room_r == '0) || (room_r == poison_count_t'(1) && i_read_grant);
  assign o_idle      = &slot_idle;

`ifndef SYNTHESIS
  logic [POISON_IDX_W:0] idle_count;

  always_comb begin
    idle_count = '0;
    for (int i = 0; i < POISON_SLOTS; i++) idle_count += (POISON_IDX_W + 1)'(slot_idle[i]);
  end

  // Every report finds a slot, because each read in flight keeps one free
  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> free_any);

  a_room_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, room_r} <= idle_count);

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_grant |-> room_r != '0);

  // Reads are held only while a poisoned line waits, never in error-free traffic
  a_hold_on_errors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_hold |-> !o_idle);

  // A report comes with the end of its read
  a_report_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_poison_valid |-> i_read_done);

  // A line read out reaches the write-back buffer soon, which holds a credit for it from P0
  for (genvar i = 0; i < POISON_SLOTS; i++) begin : g_wb_wait
    logic [6:0] wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || state_r[i] != POISON_WB_WAIT) wait_r <= '0;
      else wait_r <= wait_r + 1'b1;
    end

    a_wb_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r <= 7'd64);
  end

  // Results only for a slot that waits for one
  for (genvar i = 0; i < POISON_SLOTS; i++) begin : g_check
    a_result_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        answer[i] |-> state_r[i] inside {POISON_INSPECT_WAIT, POISON_INVAL_WAIT});

    a_guard_answer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        result_hit[i] && skip_r[i] != '0 |-> i_wres.kind == WRES_DONE);
  end
`endif

endmodule
