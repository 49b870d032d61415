// Retention queue

module pt_retq
  import pt_pkg::*;
  import pt_sc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Victims to retain, from P3 of a select pass, and their data from the data array
  input  logic                    i_push_valid,
  input  retq_push_t              i_push,
  output logic                    o_room,
  output logic       [RETQ_W-1:0] o_push_idx,
  input  logic                    i_data_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  dres_t                   i_data,
  /* verilator lint_on UNUSEDSIGNAL */

  // Lines and ways held for the hazard CAM and victim selection
  output logic       [RETQ_DEPTH-1:0] o_cam_valid,
  output line_addr_t [RETQ_DEPTH-1:0] o_cam_addr,
  output logic       [RETQ_DEPTH-1:0] o_resv_valid,
  output set_t       [RETQ_DEPTH-1:0] o_resv_set,
  output way_t       [RETQ_DEPTH-1:0] o_resv_way,
  output logic       [RETQ_DEPTH-1:0] o_victim_valid,
  output line_addr_t [RETQ_DEPTH-1:0] o_victim_addr,

  // Select and install passes on the destination set, and their outcomes
  output logic       o_pass_valid,
  input  logic       i_pass_ready,
  output retq_pass_t o_pass,
  input  logic       i_res_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  mres_t      i_res,
  /* verilator lint_on UNUSEDSIGNAL */

  // Lines that could not be retained, for the write-back buffer
  output logic      o_wb_valid,
  input  logic      i_wb_ready,
  output wb_entry_t o_wb,

  output logic o_empty
);

  localparam int unsigned ENTRIES = RETQ_DEPTH;
  localparam int unsigned HALF_WORDS = WORDS_PER_LINE / 2;

  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [RETQ_W-1:0] entry_idx_t;

  retq_state_e  [ENTRIES-1:0]                     state_r;
  retq_state_e  [ENTRIES-1:0]                     state_nxt;
  retq_state_e  [ENTRIES-1:0]                     state_held;
  retq_push_t   [ENTRIES-1:0]                     line_r;
  logic         [ENTRIES-1:0]                     dirty_r;
  line_data_t   [ENTRIES-1:0]                     data_r;
  word_flags_t  [ENTRIES-1:0]                     poison_r;
  logic         [ENTRIES-1:0][               1:0] halves_r;
  logic         [ENTRIES-1:0][RETQ_BACKOFF_W-1:0] backoff_r;
  way_t         [ENTRIES-1:0]                     way_r;
  logic         [ENTRIES-1:0]                     victim_valid_r;
  line_addr_t   [ENTRIES-1:0]                     victim_addr_r;
  victim_info_t [ENTRIES-1:0]                     victim_info_r;
  logic         [ENTRIES-1:0][       ENTRIES-1:0] older_r;

  logic         [ENTRIES-1:0][               1:0] halves_nxt;
  logic         [ENTRIES-1:0]                     dirty_nxt;
  logic         [ENTRIES-1:0][               1:0] halves_held;
  logic         [ENTRIES-1:0]                     dirty_held;
  logic         [ENTRIES-1:0][       ENTRIES-1:0] older_nxt;
  logic         [ENTRIES-1:0][       ENTRIES-1:0] older_pick;
  entry_vec_t                                     busy;
  entry_vec_t                                     data_done;
  entry_vec_t                                     push_hit;
  entry_vec_t                                     data_hit;
  entry_vec_t                                     res_hit;
  entry_vec_t                                     pass_req;
  entry_vec_t                                     pass_req_nxt;
  entry_vec_t                                     pass_grant;
  entry_vec_t                                     pass_taken;
  entry_vec_t                                     wb_req;
  entry_vec_t                                     wb_grant;
  entry_vec_t                                     wb_taken;
  entry_idx_t                                     free_idx;
  logic                                           any_free;
  entry_idx_t                                     pass_idx_nxt;
  entry_idx_t                                     pass_idx_r;
  entry_idx_t                                     wb_idx_nxt;
  entry_idx_t                                     wb_idx_r;
  entry_vec_t   [        1:0]                     pass_req_by_push;
  entry_vec_t   [        1:0]                     wb_req_by_push;
  entry_idx_t   [        1:0]                     pass_idx_by_push;
  entry_idx_t   [        1:0]                     wb_idx_by_push;
  logic         [        1:0]                     install_by_push;
  set_t         [        1:0]                     dest_by_push;
  logic                                           offer_install_nxt;
  set_t                                           offer_dest_nxt;
  logic                                           offer_install_r;
  logic                                           offer_valid_r;
  set_t                                           offer_dest_r;
  logic                                           data_for_us;

  // Find the entry a push takes
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      busy[e]      = state_r[e] != RQ_FREE;
      data_done[e] = &halves_r[e];
    end
  end

  pt_find_first #(
    .N    (ENTRIES),
    .IDX_W(RETQ_W)
  ) u_free (
    .i_bits (~busy),
    .o_index(free_idx),
    .o_any  (any_free)
  );

  assign o_room      = any_free;
  assign o_push_idx  = free_idx;

  // Decode the strobes of each entry
  assign data_for_us = i_data_valid && (i_data.dst == DDST_RETQ);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      push_hit[e] = i_push_valid && (free_idx == entry_idx_t'(e));
      data_hit[e] = data_for_us && (i_data.slot[RETQ_W-1:0] == entry_idx_t'(e));
      res_hit[e]  = i_res_valid && (i_res.idx[RETQ_W-1:0] == entry_idx_t'(e));
    end
  end

  // Request passes and write-backs. An install waits for both halves of the line, and so does
  // the select of a clean line, which carries the poison flags: a clean line with an
  // uncorrectable word is dropped at its select.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      pass_req[e] = ((state_r[e] == RQ_SELECT) && (dirty_r[e] || data_done[e])) ||
          ((state_r[e] == RQ_INSTALL) && data_done[e]);
      wb_req[e]   = (state_r[e] == RQ_EVICT) && data_done[e] && dirty_r[e];
    end
  end

  assign o_wb_valid   = |wb_req;

  // Find the offers taken
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      pass_taken[e] = o_pass_valid && i_pass_ready && (pass_idx_r == entry_idx_t'(e));
      wb_taken[e]   = o_wb_valid && i_wb_ready && (wb_idx_r == entry_idx_t'(e));
    end
  end

  // Step each entry as if nothing were pushed, and let a push start a free entry
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      state_held[e] = state_r[e];
      unique case (state_r[e])
        RQ_FREE: ;

        RQ_SELECT: begin
          if (pass_taken[e]) state_held[e] = RQ_SELECT_WAIT;
        end

        RQ_SELECT_WAIT: begin
          if (res_hit[e]) begin
            unique case (i_res.kind)
              MRES_SELECTED: state_held[e] = RQ_INSTALL;
              MRES_RETRY:    state_held[e] = RQ_BACKOFF;
              default:       state_held[e] = RQ_EVICT;
            endcase
          end
        end

        RQ_BACKOFF: begin
          if (backoff_r[e] == '0) state_held[e] = RQ_SELECT;
        end

        RQ_INSTALL: begin
          if (pass_taken[e]) state_held[e] = RQ_INSTALL_WAIT;
        end

        RQ_INSTALL_WAIT: begin
          if (res_hit[e]) begin
            state_held[e] = (i_res.kind == MRES_INSTALLED) ? RQ_FREE : RQ_SELECT;
          end
        end

        RQ_EVICT: begin
          if (data_done[e] && (!dirty_r[e] || wb_taken[e])) state_held[e] = RQ_FREE;
        end

        default: state_held[e] = RQ_FREE;
      endcase
      state_nxt[e] = (push_hit[e] && state_r[e] == RQ_FREE) ? RQ_SELECT : state_held[e];
    end
  end

  // Track the halves, the dirty bit and the age of each entry. Every entry already in use is
  // older than a new one.
  always_comb begin
    halves_held = halves_r;
    dirty_held  = dirty_r;
    older_nxt   = older_r;
    for (int e = 0; e < ENTRIES; e++) begin
      if (data_hit[e]) begin
        halves_held[e][i_data.half] = 1'b1;
        dirty_held[e]               = dirty_r[e] || i_data.dirty;
      end
      if (push_hit[e]) begin
        for (int f = 0; f < ENTRIES; f++) begin
          older_nxt[e][f] = 1'b0;
          if (f != e) older_nxt[f][e] = busy[f];
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      halves_nxt[e] = push_hit[e] ? 2'b00 : halves_held[e];
      dirty_nxt[e]  = push_hit[e] ? i_push.dirty : dirty_held[e];
    end
  end

  // Order the entries for the next offers from flops alone. An entry in use is older than
  // one pushed now, so the push, which comes late from P3, steers no age compare.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        older_pick[e][f] = busy[e] && (!busy[f] || older_r[e][f]);
      end
    end
  end

  // Choose next cycle's offers from the next state, oldest requester first, so that the
  // payload multiplexers are steered from flops. Both offers are chosen with and without a
  // push, and the push, which comes late from P3, picks between them last. An offer that was
  // not taken is held, so the payload stays stable until the pipeline takes it.
  always_comb begin
    logic              pushed;
    retq_state_e       state;
    logic        [1:0] halves;
    logic              dirty;
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        pushed = (p == 1) && (free_idx == entry_idx_t'(e));
        state = (pushed && state_r[e] == RQ_FREE) ? RQ_SELECT : state_held[e];
        halves = pushed ? 2'b00 : halves_held[e];
        dirty = pushed ? i_push.dirty : dirty_held[e];
        pass_req_by_push[p][e] = ((state == RQ_SELECT) && (dirty || (&halves))) ||
            ((state == RQ_INSTALL) && (&halves));
        wb_req_by_push[p][e] = (state == RQ_EVICT) && (&halves) && dirty;
      end

      // Grant the oldest requester
      for (int e = 0; e < ENTRIES; e++) begin
        pass_grant[e] = pass_req_by_push[p][e];
        wb_grant[e]   = wb_req_by_push[p][e];
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e) begin
            pass_grant[e] &= !(pass_req_by_push[p][f] && older_pick[f][e]);
            wb_grant[e] &= !(wb_req_by_push[p][f] && older_pick[f][e]);
          end
        end
      end
      pass_idx_by_push[p] = '0;
      wb_idx_by_push[p]   = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (pass_grant[e]) pass_idx_by_push[p] |= entry_idx_t'(e);
        if (wb_grant[e]) wb_idx_by_push[p] |= entry_idx_t'(e);
      end
      if (o_pass_valid && !i_pass_ready) pass_idx_by_push[p] = pass_idx_r;
      if (o_wb_valid && !i_wb_ready) wb_idx_by_push[p] = wb_idx_r;

      // Take the kind and destination of the offer
      pushed = (p == 1) && (free_idx == pass_idx_by_push[p]);
      state = (pushed && state_r[pass_idx_by_push[p]] == RQ_FREE) ? RQ_SELECT :
          state_held[pass_idx_by_push[p]];
      install_by_push[p] = state == RQ_INSTALL;
      dest_by_push[p] = busy[pass_idx_by_push[p]] ? line_r[pass_idx_by_push[p]].dest : i_push.dest;
    end
  end

  // Register the valid bit, kind and destination of the next offer as well, so that the arbiter's
  // grant and its bank and set checks start from flops. A free entry loads the offered line now.
  assign pass_req_nxt      = pass_req_by_push[i_push_valid];
  assign pass_idx_nxt      = pass_idx_by_push[i_push_valid];
  assign wb_idx_nxt        = wb_idx_by_push[i_push_valid];
  assign offer_install_nxt = install_by_push[i_push_valid];
  assign offer_dest_nxt    = dest_by_push[i_push_valid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r   <= 1'b0;
      offer_install_r <= 1'b0;
    end else begin
      offer_valid_r   <= |pass_req_nxt;
      offer_install_r <= offer_install_nxt;
    end
  end

  assign o_pass_valid = offer_valid_r;

  always_ff @(posedge i_clk) begin
    offer_dest_r <= offer_dest_nxt;
  end

  // Hold control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= {ENTRIES{RQ_FREE}};
      halves_r       <= '0;
      dirty_r        <= '0;
      older_r        <= '0;
      backoff_r      <= '0;
      victim_valid_r <= '0;
      pass_idx_r     <= '0;
      wb_idx_r       <= '0;
    end else begin
      state_r    <= state_nxt;
      halves_r   <= halves_nxt;
      dirty_r    <= dirty_nxt;
      older_r    <= older_nxt;
      pass_idx_r <= pass_idx_nxt;
      wb_idx_r   <= wb_idx_nxt;
      for (int e = 0; e < ENTRIES; e++) begin
        if ((state_r[e] == RQ_SELECT_WAIT) && res_hit[e]) begin
          backoff_r[e]      <= RETQ_BACKOFF_W'(RETQ_BACKOFF_CYCLES - 1);
          victim_valid_r[e] <= i_res.victim_valid;
        end else if (state_r[e] == RQ_BACKOFF) begin
          backoff_r[e] <= backoff_r[e] - 1'b1;
        end
      end
    end
  end

  // Build the pass and the write-back of the granted entry
  always_comb begin
    o_pass.kind    = offer_install_r ? MOP_INSTALL : MOP_SELECT;
    o_pass.idx     = pass_idx_r;
    o_pass.addr    = line_r[pass_idx_r].addr;
    o_pass.src_set = line_r[pass_idx_r].src_set;
    o_pass.dest    = offer_dest_r;
    o_pass.slot    = line_r[pass_idx_r].slot;
    o_pass.part    = line_r[pass_idx_r].part;
    o_pass.way     = way_r[pass_idx_r];
    o_pass.dirty   = dirty_r[pass_idx_r];
    o_pass.poison  = poison_r[pass_idx_r];
    o_pass.victim  = victim_info_r[pass_idx_r];
    o_pass.data    = data_r[pass_idx_r];
  end

  assign o_wb.addr   = line_r[wb_idx_r].addr;
  assign o_wb.mask   = '1;
  assign o_wb.poison = poison_r[wb_idx_r];
  assign o_wb.data   = data_r[wb_idx_r];

  // Hold the line, its data and the way it was given. A free entry loads every offered line,
  // so that the push, which comes late from P3, steers no data flop.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!busy[e]) line_r[e] <= i_push;

      if (data_hit[e]) begin
        data_r[e][i_data.half*HALF_W+:HALF_W]           <= i_data.data;
        poison_r[e][i_data.half*HALF_WORDS+:HALF_WORDS] <= i_data.poison;
      end

      if ((state_r[e] == RQ_SELECT_WAIT) && res_hit[e]) begin
        way_r[e]         <= i_res.way;
        victim_addr_r[e] <= i_res.victim_addr;
        victim_info_r[e] <= i_res.victim;
      end
    end
  end

  // Show the entries to the hazard CAM and victim selection
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_cam_valid[e]    = busy[e];
      o_cam_addr[e]     = line_r[e].addr;
      o_resv_valid[e]   = (state_r[e] == RQ_INSTALL) || (state_r[e] == RQ_INSTALL_WAIT);
      o_resv_set[e]     = line_r[e].dest;
      o_resv_way[e]     = way_r[e];
      o_victim_valid[e] = o_resv_valid[e] && victim_valid_r[e];
      o_victim_addr[e]  = victim_addr_r[e];
    end
  end

  assign o_empty = !(|busy);

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_room);

  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_for_us |-> busy[i_data.slot[RETQ_W-1:0]] &&
      !halves_r[i_data.slot[RETQ_W-1:0]][i_data.half] &&
      (i_data.slot[ROB_W-1:RETQ_W] == '0));

  a_res_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid |-> (state_r[i_res.idx[RETQ_W-1:0]] inside {RQ_SELECT_WAIT, RQ_INSTALL_WAIT}) &&
      (i_res.idx[MSHR_W-1:RETQ_W] == '0));

  a_res_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && (state_r[i_res.idx[RETQ_W-1:0]] == RQ_SELECT_WAIT) |->
      i_res.kind inside {MRES_SELECTED, MRES_NO_WAY, MRES_RETRY});

  a_res_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && (state_r[i_res.idx[RETQ_W-1:0]] == RQ_INSTALL_WAIT) |->
      i_res.kind inside {MRES_INSTALLED, MRES_REJECTED});

  // Keep the fields a pass of its kind carries. A select carries no data, so a half that
  // arrives while the select is offered does not change the offer.
  function automatic retq_pass_t pass_fields(input retq_pass_t value);
    retq_pass_t result;
    result = value;
    if (value.kind == MOP_SELECT) begin
      result.way    = '0;
      result.dirty  = 1'b0;
      result.poison = '0;
      result.victim = '0;
      result.data   = '0;
    end
    return result;
  endfunction

  a_pass_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(
      pass_fields(o_pass)
  ));

  a_wb_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
      o_wb
  ));

  // The registered kind and destination are those of the offered entry
  a_offer_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid |-> (offer_install_r == (state_r[pass_idx_r] == RQ_INSTALL)) &&
      (offer_dest_r == line_r[pass_idx_r].dest));

  a_pass_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_valid |-> pass_req[pass_idx_r]);

  a_offer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_valid == (|pass_req));

  a_wb_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_valid |-> wb_req[wb_idx_r]);

  a_clean_select_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && (o_pass.kind == MOP_SELECT) && !o_pass.dirty |-> data_done[pass_idx_r]);

  a_install_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && (o_pass.kind == MOP_INSTALL) |-> data_done[pass_idx_r]);

  // Check that of two entries in use, exactly one is older
  function automatic logic ages_consistent(input entry_vec_t in_use,
                                           input logic [ENTRIES-1:0][ENTRIES-1:0] older);
    logic ok;
    ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        if ((e != f) && in_use[e] && in_use[f]) ok &= older[e][f] != older[f][e];
      end
    end
    return ok;
  endfunction

  a_age_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ages_consistent(busy, older_r));

  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (busy == '0));
`endif

endmodule
