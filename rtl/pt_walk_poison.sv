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
  output logic      [POISON_SLOTS-1:0] o_ready,
  output logic      [POISON_SLOTS-1:0] o_ready_nxt,
  output walk_op_t  [POISON_SLOTS-1:0] o_op,
  input  logic      [POISON_SLOTS-1:0] i_issue,
  input  logic                         i_wres_valid,
  // The SCT row and the read-out flag of a result serve the walk only
  /* verilator lint_off UNUSEDSIGNAL */
  input  walk_res_t                    i_wres,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic o_idle
);

  poison_state_e [POISON_SLOTS-1:0] state_r;
  set_t          [POISON_SLOTS-1:0] set_r;
  way_t          [POISON_SLOTS-1:0] way_r;
  line_addr_t    [POISON_SLOTS-1:0] addr_r;
  victim_info_t  [POISON_SLOTS-1:0] entry_r;
  tag_t          [POISON_SLOTS-1:0] tag_r;
  logic          [POISON_SLOTS-1:0] dirty_r;
  logic          [POISON_SLOTS-1:0] err_r;
  backoff_t      [POISON_SLOTS-1:0] count_r;
  logic          [POISON_SLOTS-1:0] ready_r;

  logic          [POISON_SLOTS-1:0] slot_idle;
  logic          [POISON_SLOTS-1:0] slot_waiting;
  logic          [POISON_SLOTS-1:0] slot_same;
  logic          [POISON_SLOTS-1:0] slot_clear;
  logic          [POISON_SLOTS-1:0] slot_done;
  logic          [POISON_SLOTS-1:0] answer;
  logic          [POISON_SLOTS-1:0] take;
  logic          [POISON_SLOTS-1:0] take_entry;
  logic          [POISON_SLOTS-1:0] back_off;
  poison_idx_t                      free_index;
  logic                             free_any;
  logic                             duplicate;
  logic                             alloc;
  poison_count_t                    room_r;
  poison_count_t                    room_up;
  poison_count_t                    room_down;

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

  // Sequence each slot: wait for its way, hold it, inspect until no miss of the line is in
  // flight, then invalidate the line without write-back if it is still there and clean
  for (genvar i = 0; i < POISON_SLOTS; i++) begin : g_slot
    line_addr_t line;
    logic       act;

    assign answer[i] = i_wres_valid && (i_wres.hold == WALK_HOLD_W'(WALK_SLOTS + i));
    assign line = entry_line(tag_r[i], set_r[i], entry_r[i].retained, entry_r[i].src_set);
    assign act = err_r[i] || (entry_r[i].valid && (line == addr_r[i]) && !dirty_r[i]);

    // Events of the slot, shared by its state and its data registers
    assign take[i] = (state_r[i] == POISON_IDLE) && alloc && (free_index == POISON_IDX_W'(i));
    assign take_entry[i] = (state_r[i] == POISON_INSPECT_WAIT) && answer[i];
    assign back_off[i] = answer[i] &&
        (((state_r[i] == POISON_INSPECT_WAIT) && (i_wres.kind == WRES_RETRY)) ||
         ((state_r[i] == POISON_INVAL_WAIT) && (i_wres.kind != WRES_DONE)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[i] <= POISON_IDLE;
      end else begin
        unique case (state_r[i])
          POISON_IDLE: if (take[i]) state_r[i] <= POISON_WAIT;

          POISON_WAIT: if (slot_clear[i]) state_r[i] <= POISON_HOLD;

          POISON_HOLD: state_r[i] <= POISON_INSPECT;

          POISON_INSPECT: if (i_issue[i]) state_r[i] <= POISON_INSPECT_WAIT;

          // The slice answers the inspection with a retry while an MSHR holds the line. Once
          // none does, no write can make the line dirty before the invalidation: every request
          // of the line replays on the held address, so no new MSHR of it can start. A busy
          // way is reserved for an install, which removes the line as well.
          POISON_INSPECT_WAIT: begin
            if (take_entry[i]) begin
              unique case (i_wres.kind)
                WRES_DONE, WRES_ERROR: state_r[i] <= POISON_DECIDE;
                WRES_RETRY:            state_r[i] <= POISON_BACKOFF;
                default:               state_r[i] <= POISON_IDLE;
              endcase
            end
          end

          POISON_DECIDE: state_r[i] <= act ? POISON_INVAL : POISON_IDLE;

          POISON_INVAL: if (i_issue[i]) state_r[i] <= POISON_INVAL_WAIT;

          // An invalidation is answered busy only while an MSHR holds the address it carries,
          // which is possible after a tag error, so the way is inspected again
          POISON_INVAL_WAIT: begin
            if (answer[i]) state_r[i] <= back_off[i] ? POISON_BACKOFF : POISON_IDLE;
          end

          POISON_BACKOFF: if (count_r[i] == '0) state_r[i] <= POISON_INSPECT;

          default: state_r[i] <= POISON_IDLE;
        endcase
      end
    end

    // Load the slot's data, which the state guards, so it takes no reset
    always_ff @(posedge i_clk) begin
      if (take[i]) begin
        set_r[i]  <= i_poison.set;
        way_r[i]  <= i_poison.way;
        addr_r[i] <= i_poison.addr;
      end

      if (take_entry[i]) begin
        entry_r[i] <= i_wres.entry;
        tag_r[i]   <= i_wres.tag;
        dirty_r[i] <= i_wres.dirty;
        err_r[i]   <= i_wres.kind == WRES_ERROR;
      end

      if (back_off[i]) begin
        count_r[i] <= WALK_BACKOFF_W'(WALK_BACKOFF - 1);
      end else if (state_r[i] == POISON_BACKOFF) begin
        count_r[i] <= count_r[i] - 1'b1;
      end
    end

    // Keep the offer in a flop of its own, so the walker's choice of the next operation starts
    // there
    assign o_ready_nxt[i] = (state_r[i] == POISON_HOLD) || (state_r[i] == POISON_DECIDE && act) ||
        (state_r[i] == POISON_BACKOFF && count_r[i] == '0) || (ready_r[i] && !i_issue[i]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r[i] <= 1'b0;
      end else begin
        ready_r[i] <= o_ready_nxt[i];
      end
    end

    always_comb begin
      unique case (state_r[i])
        POISON_DECIDE: slot_done[i] = !act;
        POISON_INSPECT_WAIT:
        slot_done[i] = answer[i] && !(i_wres.kind inside {WRES_DONE, WRES_ERROR, WRES_RETRY});
        POISON_INVAL_WAIT: slot_done[i] = answer[i] && (i_wres.kind == WRES_DONE);
        default: slot_done[i] = 1'b0;
      endcase
    end

    // Hold the line from the report on, and the way once no other slot owns it
    assign o_owned[i]           = !slot_idle[i];
    assign o_hold_valid[i]      = !slot_idle[i] && !slot_waiting[i];
    assign o_hold_set[i]        = set_r[i];
    assign o_hold_way[i]        = way_r[i];
    assign o_hold_addr_valid[i] = !slot_idle[i];
    assign o_hold_addr[i]       = addr_r[i];

    // Offer the inspection or the invalidation. An inspection from these slots also checks
    // its line against the MSHRs.
    assign o_ready[i]           = ready_r[i];

    always_comb begin
      o_op[i]           = '0;
      o_op[i].kind      = (state_r[i] == POISON_INVAL) ? WOP_INVAL : WOP_INSPECT;
      o_op[i].hold      = WALK_HOLD_W'(WALK_SLOTS + i);
      o_op[i].set       = set_r[i];
      o_op[i].way       = way_r[i];
      o_op[i].writeback = 1'b0;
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
  logic [          12:0] hold_age_r;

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

  // Reads stop for a bounded time, because every slot is idle again within its bound
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_read_hold) hold_age_r <= '0;
    else hold_age_r <= hold_age_r + 1'b1;
  end

  a_read_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_age_r < 13'(POISON_LIFE_MAX));

  for (genvar i = 0; i < POISON_SLOTS; i++) begin : g_check
    logic [12:0] age_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || slot_idle[i]) age_r <= '0;
      else age_r <= age_r + 1'b1;
    end

    a_life_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r < 13'(POISON_LIFE_MAX));

    a_result_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        answer[i] |-> state_r[i] inside {POISON_INSPECT_WAIT, POISON_INVAL_WAIT});

    a_ready_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ready_r[i] == (state_r[i] inside {POISON_INSPECT, POISON_INVAL}));

    a_error_inspect :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        answer[i] && i_wres.kind == WRES_ERROR |-> state_r[i] == POISON_INSPECT_WAIT);
  end
`endif

endmodule
