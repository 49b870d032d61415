// Write tracker answer properties

module wtrk_props
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic                      i_alloc_valid,
  input logic         [S_ID_W-1:0] i_alloc_id,
  input wtrk_idx_t                 o_alloc_idx,
  input logic                      o_full,
  input logic                      i_wdone_valid,
  input wtrk_idx_t                 i_wdone_idx,
  input burst_lines_t              i_wdone_sent,
  input logic                      i_wack_valid,
  input wr_ack_t                   i_wack,
  input logic                      o_bvalid,
  input logic                      i_bready,
  input logic                      b_load,
  input wtrk_idx_t                 pick_index_r,

  // Tracker state, for the invariants that make the answer proof inductive
  input logic                          pick_valid_r,
  input logic                          new_valid_r,
  input wtrk_idx_t                     new_idx_r,
  input logic                          wdone_valid_r,
  input wtrk_idx_t                     wdone_idx_r,
  input burst_lines_t                  wdone_sent_r,
  input logic         [      WTRK_W:0] alloc_ptr_r,
  input logic         [      WTRK_W:0] head_ptr_r,
  input logic         [WTRK_DEPTH-1:0] live_r,
  input logic         [WTRK_DEPTH-1:0] wdone_r,
  input logic         [WTRK_DEPTH-1:0] done_r,
  input logic         [WTRK_DEPTH-1:0] answered_r,
  input burst_lines_t [WTRK_DEPTH-1:0] sent_r,
  input burst_lines_t [WTRK_DEPTH-1:0] acked_r,

  // Predecessor chains, for the chain invariants
  input logic         [WTRK_DEPTH-1:0][S_ID_W-1:0] id_r,
  input logic         [WTRK_DEPTH-1:0]             blocked_r,
  input logic         [WTRK_DEPTH-1:0]             tail_r,
  input wtrk_idx_t    [WTRK_DEPTH-1:0]             pred_r,
  input logic         [    S_ID_W-1:0]             new_id_r,
  input logic                                      ld_valid_r,
  input wtrk_idx_t                                 ld_index_r
);

  localparam int unsigned COUNT_W = WTRK_W + 2;

  logic                                      started_r = 1'b0;
  logic         [WTRK_DEPTH-1:0]             held_r;
  logic         [WTRK_DEPTH-1:0]             young_r;
  logic         [WTRK_DEPTH-1:0]             ended_r;
  burst_lines_t [WTRK_DEPTH-1:0]             ended_sent_r;
  burst_lines_t [WTRK_DEPTH-1:0]             commits_r;
  logic         [WTRK_DEPTH-1:0]             gave_r;
  logic         [    S_ID_W-1:0]             chosen_id;
  logic         [   COUNT_W-1:0]             id_allocs_r;
  logic         [   COUNT_W-1:0]             id_answers_r;
  logic                                      track_r;
  wtrk_idx_t                                 track_idx_r;
  logic         [   COUNT_W-1:0]             track_seq_r;
  logic                                      track_answered_r;
  logic                                      load_chosen;
  logic                                      track_gone_r;
  logic         [WTRK_DEPTH-1:0][S_ID_W-1:0] id_of_r;
  // Left undriven, so the prover sets it freely in every cycle
  logic                                      pick_free;

  // Hold an ID, chosen freely at the start
  always_ff @(posedge i_clk) chosen_id <= chosen_id;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment: reset first; allocate with room; end the W beats of a held burst once, a
  // cycle after its allocation or later, with at least the lines already committed; commit
  // only lines sent by a held burst, after its allocation is written. Two IDs and two lines
  // a burst keep the search small.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_alloc_valid || !o_full);
      assume (i_alloc_id[S_ID_W-1:1] == '0);
      assume (!i_wdone_valid || (held_r[i_wdone_idx] && !ended_r[i_wdone_idx] &&
          i_wdone_sent >= commits_r[i_wdone_idx] && i_wdone_sent != '0 &&
          i_wdone_sent <= LINES_W'(2)));
      assume (!i_wack_valid || (held_r[i_wack.idx] && !young_r[i_wack.idx] &&
          (!ended_r[i_wack.idx] || commits_r[i_wack.idx] < ended_sent_r[i_wack.idx]) &&
          commits_r[i_wack.idx] < LINES_W'(2)));
      assume (!(i_wdone_valid && i_wack_valid && i_wdone_idx == i_wack.idx &&
          i_wdone_sent == commits_r[i_wdone_idx]));
    end
  end

  // Follow every burst from allocation to its answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      young_r <= '0;
      ended_r <= '0;
      gave_r  <= '0;
    end else begin
      young_r <= '0;
      for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
        if (i_alloc_valid && o_alloc_idx == WTRK_W'(e)) begin
          held_r[e]    <= 1'b1;
          young_r[e]   <= 1'b1;
          ended_r[e]   <= 1'b0;
          gave_r[e]    <= 1'b0;
          commits_r[e] <= '0;
        end else begin
          if (i_wdone_valid && i_wdone_idx == WTRK_W'(e)) begin
            ended_r[e]      <= 1'b1;
            ended_sent_r[e] <= i_wdone_sent;
          end
          if (i_wack_valid && i_wack.idx == WTRK_W'(e)) begin
            commits_r[e] <= commits_r[e] + 1'b1;
          end
          if (b_load && pick_index_r == WTRK_W'(e)) begin
            gave_r[e] <= 1'b1;
            held_r[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Count the chosen ID's allocations and answers, and follow one of its bursts, chosen
  // freely, with its place among them
  assign load_chosen = b_load && track_r && !track_gone_r && pick_index_r == track_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_allocs_r      <= '0;
      id_answers_r     <= '0;
      track_r          <= 1'b0;
      track_gone_r     <= 1'b0;
      track_answered_r <= 1'b0;
    end else begin
      if (i_alloc_valid && i_alloc_id == chosen_id) begin
        id_allocs_r <= id_allocs_r + 1'b1;
      end
      if (b_load && held_r[pick_index_r] && id_of_r[pick_index_r] == chosen_id) begin
        id_answers_r <= id_answers_r + 1'b1;
      end
      if (i_alloc_valid && i_alloc_id == chosen_id && !track_r && pick_free) begin
        track_r     <= 1'b1;
        track_idx_r <= o_alloc_idx;
        track_seq_r <= id_allocs_r;
      end
      if (load_chosen) begin
        track_answered_r <= 1'b1;
      end
      if (track_r && i_alloc_valid && o_alloc_idx == track_idx_r) begin
        track_gone_r <= 1'b1;
      end
    end
  end

  // Keep each burst's ID
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) id_of_r[o_alloc_idx] <= i_alloc_id;
  end

  // Every answer is for a held burst whose W beats are in and whose lines are all
  // committed; the chosen burst is answered once, after every older burst of its ID. The
  // answer task proves the first three for all depths, with the invariants below, the order
  // task checks the same-ID order to its depth, and the chain task checks the chain
  // invariants to its depth.
`ifdef WTRK_ANSWER
  a_answer_held :
  assert property (@(posedge i_clk) !i_rst_n || !b_load || held_r[pick_index_r]);
  a_answer_complete :
  assert property (@(posedge i_clk) !i_rst_n || !b_load ||
      (ended_r[pick_index_r] && commits_r[pick_index_r] == ended_sent_r[pick_index_r]));
  a_answer_once :
  assert property (@(posedge i_clk) !i_rst_n || !load_chosen || !track_answered_r);
`elsif WTRK_CHAIN
`else
  a_same_id_order :
  assert property (@(posedge i_clk) !i_rst_n || !load_chosen || id_answers_r == track_seq_r);
`endif

  // Invariants: the ring holds exactly the live entries and the one being written, the
  // harness follows each entry's W end and commits, and the chosen burst is answered when
  // its entry says so
  wtrk_idx_t                  head_idx;
  logic      [      WTRK_W:0] used;
  logic      [WTRK_DEPTH-1:0] in_ring;
  logic      [WTRK_DEPTH-1:0] pending;
  logic      [WTRK_DEPTH-1:0] ending;
  logic      [WTRK_DEPTH-1:0] entry_ok;
  logic                       ring_ok;

  assign head_idx = head_ptr_r[WTRK_W-1:0];
  assign used     = alloc_ptr_r - head_ptr_r;

  always_comb begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      in_ring[e] = (WTRK_W + 1)'(WTRK_W'(WTRK_W'(e) - head_idx)) < used;
      pending[e] = new_valid_r && new_idx_r == WTRK_W'(e);
      ending[e] = wdone_valid_r && wdone_idx_r == WTRK_W'(e);
      entry_ok[e] = live_r[e] == (in_ring[e] && !pending[e]) &&
          held_r[e] == (in_ring[e] && (pending[e] || !answered_r[e])) &&
          (!held_r[e] || !gave_r[e]) &&
          (!pending[e] || (!ended_r[e] && commits_r[e] == '0 && young_r[e])) &&
          (!young_r[e] || pending[e]) &&
          (!live_r[e] || acked_r[e] == commits_r[e]) &&
          (!live_r[e] || wdone_r[e] == (ended_r[e] && !ending[e])) &&
          (!live_r[e] || !wdone_r[e] ||
           (sent_r[e] == ended_sent_r[e] && acked_r[e] <= sent_r[e])) &&
          (!live_r[e] || done_r[e] == (wdone_r[e] && acked_r[e] == sent_r[e])) &&
          (!in_ring[e] || !ended_r[e] || commits_r[e] <= ended_sent_r[e]);
    end
    ring_ok = used <= (WTRK_W + 1)'(WTRK_DEPTH) &&
        o_full == (used == (WTRK_W + 1)'(WTRK_DEPTH)) &&
        (!new_valid_r ||
         (in_ring[new_idx_r] && WTRK_W'(new_idx_r + 1'b1) == alloc_ptr_r[WTRK_W-1:0])) &&
        (!pick_valid_r ||
         (live_r[pick_index_r] && !answered_r[pick_index_r] && done_r[pick_index_r])) &&
        (!wdone_valid_r ||
         (live_r[wdone_idx_r] && !answered_r[wdone_idx_r] && !wdone_r[wdone_idx_r] &&
          ended_r[wdone_idx_r] && wdone_sent_r == ended_sent_r[wdone_idx_r])) &&
        (track_r || (!track_answered_r && !track_gone_r)) &&
        (!track_r || track_gone_r || track_answered_r == gave_r[track_idx_r]);
  end

  // Chain invariants: a live entry keeps its burst's ID; of the live entries of one ID only
  // the newest is a tail, an answered entry has every older one answered, an entry waits on
  // every older unanswered one, and a waiting entry's predecessor is the newest older entry
  // of its ID, live and unanswered until the cycle after its answer. The pick and the answer
  // that unblocks are never blocked.
  wtrk_idx_t [WTRK_DEPTH-1:0] age;
  logic      [WTRK_DEPTH-1:0] chain_ok;
  logic      [WTRK_DEPTH-1:0] has_younger;
  logic                       order_ok;

  always_comb begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      age[e] = WTRK_W'(WTRK_W'(e) - head_idx);
    end
    has_younger = '0;
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      chain_ok[e] = (!live_r[e] || id_r[e] == id_of_r[e]) &&
          (!pending[e] || new_id_r == id_of_r[e]) &&
          (!live_r[e] || !blocked_r[e] ||
           (live_r[pred_r[e]] && id_r[pred_r[e]] == id_r[e] && age[pred_r[e]] < age[e] &&
            (!answered_r[pred_r[e]] || (ld_valid_r && ld_index_r == pred_r[e]))));
      for (int unsigned f = 0; f < WTRK_DEPTH; f++) begin
        if (f != e && live_r[e] && live_r[f] && id_r[f] == id_r[e] && age[f] < age[e]) begin
          chain_ok[e] = chain_ok[e] && !tail_r[f] && (!answered_r[e] || answered_r[f]) &&
              (answered_r[f] || blocked_r[e]) &&
              (!blocked_r[e] || age[pred_r[e]] >= age[f]);
          has_younger[f] = 1'b1;
        end
      end
    end
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      chain_ok[e] = chain_ok[e] && (!live_r[e] || tail_r[e] || has_younger[e]);
    end
    order_ok = (!pick_valid_r || !blocked_r[pick_index_r]) &&
        (!ld_valid_r || (live_r[ld_index_r] && answered_r[ld_index_r]));
  end

`ifdef WTRK_ANSWER
  a_ring :
  assert property (@(posedge i_clk) !i_rst_n || ring_ok);

  for (genvar e = 0; e < WTRK_DEPTH; e++) begin : g_entry
    a_entry :
    assert property (@(posedge i_clk) !i_rst_n || entry_ok[e]);
  end
`elsif WTRK_CHAIN
  // Assume the ring invariants, which the answer task proves, and check the chains in the
  // cycle they describe
  always_comb begin
    if (i_rst_n) begin
      assume (ring_ok);
      assume (&entry_ok);
      a_order : assert (order_ok);
      a_chain : assert (&chain_ok);
    end
  end
`endif

endmodule

bind pt_wtrk wtrk_props u_props (.*);
