// Write tracker and B channel

module pt_wtrk
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Allocation at the start of a burst's W beats
  input  logic                   i_alloc_valid,
  input  logic      [S_ID_W-1:0] i_alloc_id,
  input  logic                   i_alloc_err,
  output wtrk_idx_t              o_alloc_idx,
  output logic                   o_full,

  // Last W beat of a burst taken, with the number of line requests it sent
  input logic         i_wdone_valid,
  input wtrk_idx_t    i_wdone_idx,
  input burst_lines_t i_wdone_sent,

  // Line commits from the response crossbar
  input logic    i_wack_valid,
  // The port field has already routed the ack here
  // verilator lint_off UNUSEDSIGNAL
  input wr_ack_t i_wack,
  // verilator lint_on UNUSEDSIGNAL

  // B channel
  output logic              o_bvalid,
  input  logic              i_bready,
  output logic [S_ID_W-1:0] o_bid,
  output logic [       1:0] o_bresp,

  output logic o_idle
);

  localparam int unsigned B_DEPTH = 2;

  typedef logic [WTRK_W:0] wtrk_ptr_t;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [1:0]        resp;
  } b_resp_t;

  wtrk_ptr_t                                 alloc_ptr_r;
  wtrk_ptr_t                                 head_ptr_r;
  wtrk_ptr_t                                 alloc_nxt;
  wtrk_ptr_t                                 head_nxt;
  logic                                      full_r;
  wtrk_idx_t                                 head_idx;
  logic                                      reclaim;

  // Per-burst state
  logic         [WTRK_DEPTH-1:0][S_ID_W-1:0] id_r;
  logic         [WTRK_DEPTH-1:0]             live_r;
  logic         [WTRK_DEPTH-1:0]             err_r;
  logic         [WTRK_DEPTH-1:0]             wdone_r;
  logic         [WTRK_DEPTH-1:0]             done_r;
  logic         [WTRK_DEPTH-1:0]             answered_r;
  logic         [WTRK_DEPTH-1:0]             blocked_r;
  logic         [WTRK_DEPTH-1:0]             tail_r;
  wtrk_idx_t    [WTRK_DEPTH-1:0]             pred_r;
  burst_lines_t [WTRK_DEPTH-1:0]             sent_r;
  burst_lines_t [WTRK_DEPTH-1:0]             acked_r;
  burst_lines_t [WTRK_DEPTH-1:0]             acked_nxt;
  burst_lines_t [WTRK_DEPTH-1:0]             sent_nxt;
  logic         [WTRK_DEPTH-1:0]             wdone_nxt;
  logic         [WTRK_DEPTH-1:0]             alloc_hit;
  logic                                      new_valid_r;
  wtrk_idx_t                                 new_idx_r;
  logic         [    S_ID_W-1:0]             new_id_r;
  logic                                      new_err_r;
  logic         [WTRK_DEPTH-1:0]             ack_hit;
  logic         [WTRK_DEPTH-1:0]             wdone_hit;
  logic         [WTRK_DEPTH-1:0]             new_match;
  wtrk_idx_t                                 new_pred;
  logic                                      wdone_valid_r;
  wtrk_idx_t                                 wdone_idx_r;
  burst_lines_t                              wdone_sent_r;

  // Answer selection
  logic         [WTRK_DEPTH-1:0]             eligible;
  logic         [WTRK_DEPTH-1:0]             taking;
  wtrk_idx_t                                 pick_index;
  logic                                      pick_any;
  logic                                      pick_valid_r;
  wtrk_idx_t                                 pick_index_r;
  logic                                      b_load;
  logic                                      ld_valid_r;
  wtrk_idx_t                                 ld_index_r;
  b_resp_t                                   b_in;
  b_resp_t                                   b_out;
  logic                                      b_full;
  logic                                      b_pop;

  assign o_alloc_idx = alloc_ptr_r[WTRK_W-1:0];
  assign head_idx    = head_ptr_r[WTRK_W-1:0];

  // Entries in AW order, freed in order once answered. The full flag is registered from the
  // next pointers, because the gather's start decision reads it.
  assign reclaim     = live_r[head_idx] && answered_r[head_idx];
  assign alloc_nxt   = alloc_ptr_r + WTRK_W'(i_alloc_valid);
  assign head_nxt    = head_ptr_r + WTRK_W'(reclaim);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      head_ptr_r  <= '0;
      full_r      <= 1'b0;
    end else begin
      alloc_ptr_r <= alloc_nxt;
      head_ptr_r  <= head_nxt;
      full_r      <= alloc_nxt == {!head_nxt[WTRK_W], head_nxt[WTRK_W-1:0]};
    end
  end

  assign o_full = full_r;

  // Write a new entry a cycle after its allocation, which is decided late from WVALID. Its
  // first line commit comes several cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r <= 1'b0;
    end else begin
      new_valid_r <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    new_idx_r <= o_alloc_idx;
    new_id_r  <= i_alloc_id;
    new_err_r <= i_alloc_err;
  end

  // Find the newest burst of the same ID still held; the new burst is answered after it
  always_comb begin
    new_pred = '0;
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      new_match[e] = live_r[e] && tail_r[e] && id_r[e] == new_id_r;
      new_pred     = new_pred | (new_match[e] ? WTRK_W'(e) : '0);
    end
  end

  // Register the end of the W beats, which is decided late in the cycle from WVALID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdone_valid_r <= 1'b0;
    end else begin
      wdone_valid_r <= i_wdone_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wdone_idx_r  <= i_wdone_idx;
    wdone_sent_r <= i_wdone_sent;
  end

  // Count the line commits up; a burst is done when its W beats are in and every line it
  // sent is committed. The compare is made on the next values, so done_r is exact.
  always_comb begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      alloc_hit[e] = new_valid_r && new_idx_r == WTRK_W'(e);
      ack_hit[e]   = i_wack_valid && i_wack.idx == WTRK_W'(e);
      wdone_hit[e] = wdone_valid_r && wdone_idx_r == WTRK_W'(e);
      acked_nxt[e] = acked_r[e] + LINES_W'(ack_hit[e]);
      sent_nxt[e]  = wdone_hit[e] ? wdone_sent_r : sent_r[e];
      wdone_nxt[e] = wdone_r[e] || wdone_hit[e];
    end
  end

  always_ff @(posedge i_clk) begin
    sent_r <= sent_nxt;
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      acked_r[e] <= alloc_hit[e] ? '0 : acked_nxt[e];
    end
    if (new_valid_r) begin
      id_r[new_idx_r]   <= new_id_r;
      pred_r[new_idx_r] <= new_pred;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      err_r      <= '0;
      wdone_r    <= '0;
      done_r     <= '0;
      answered_r <= '0;
      blocked_r  <= '0;
      tail_r     <= '0;
    end else begin
      wdone_r <= wdone_nxt & ~alloc_hit;
      for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
        done_r[e] <= !alloc_hit[e] && wdone_nxt[e] && acked_nxt[e] == sent_nxt[e];
        if (alloc_hit[e]) begin
          live_r[e]     <= 1'b1;
          err_r[e]      <= new_err_r;
          answered_r[e] <= 1'b0;
          blocked_r[e]  <= |(new_match & ~answered_r);
          tail_r[e]     <= 1'b1;
        end else begin
          if (reclaim && head_idx == WTRK_W'(e)) begin
            live_r[e] <= 1'b0;
          end
          if (ack_hit[e] && i_wack.err) begin
            err_r[e] <= 1'b1;
          end
          if (b_load && pick_index_r == WTRK_W'(e)) begin
            answered_r[e] <= 1'b1;
          end
          if (ld_valid_r && pred_r[e] == ld_index_r) begin
            blocked_r[e] <= 1'b0;
          end
          if (new_valid_r && new_match[e]) begin
            tail_r[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Pick the oldest answerable burst. The one answered this cycle is masked, so the
  // registered pick is never stale.
  assign eligible = live_r & done_r & ~answered_r & ~blocked_r;
  assign taking   = b_load ? WTRK_DEPTH'(1'b1) << pick_index_r : '0;

  pt_ingress_pick #(
    .N(WTRK_DEPTH)
  ) u_pick (
    .i_bits (eligible & ~taking),
    .i_start(head_idx),
    .o_index(pick_index),
    .o_any  (pick_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      ld_valid_r   <= 1'b0;
    end else begin
      pick_valid_r <= pick_any;
      ld_valid_r   <= b_load;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_index_r <= pick_index;
    ld_index_r   <= pick_index_r;
  end

  // Queue the answers for B
  assign b_load    = pick_valid_r && !b_full;
  assign b_in.id   = id_r[pick_index_r];
  assign b_in.resp = err_r[pick_index_r] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign b_pop     = o_bvalid && i_bready;

  pt_fifo #(
    .WIDTH($bits(b_resp_t)),
    .DEPTH(B_DEPTH)
  ) u_b_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (b_load),
    .i_data (b_in),
    .i_pop  (b_pop),
    .o_data (b_out),
    .o_valid(o_bvalid),
    .o_full (b_full)
  );

  assign o_bid   = b_out.id;
  assign o_bresp = b_out.resp;
  assign o_idle  = alloc_ptr_r == head_ptr_r && !o_bvalid;

`ifndef SYNTHESIS
  wtrk_idx_t                  ack_offset;
  wtrk_idx_t                  wdone_offset;
  wtrk_ptr_t                  used;
  wtrk_idx_t                  load_age;
  logic      [WTRK_DEPTH-1:0] older_same_id;

  assign ack_offset   = i_wack.idx - head_idx;
  assign wdone_offset = wdone_idx_r - head_idx;
  assign used         = alloc_ptr_r - head_ptr_r;
  assign load_age     = pick_index_r - head_idx;

  always_comb begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      older_same_id[e] = live_r[e] && !answered_r[e] && id_r[e] == id_r[pick_index_r] &&
          WTRK_W'(WTRK_W'(e) - head_idx) < load_age;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !o_full);

  a_same_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_load |-> older_same_id == '0);

  a_answer_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_load |-> live_r[pick_index_r] && done_r[pick_index_r] && !answered_r[pick_index_r] &&
      acked_r[pick_index_r] == sent_r[pick_index_r]);

  a_ack_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wack_valid |-> (WTRK_W + 1)'(ack_offset) < used && live_r[i_wack.idx] &&
      !done_r[i_wack.idx]);

  a_ack_not_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wack_valid && wdone_r[i_wack.idx] |-> acked_r[i_wack.idx] < sent_r[i_wack.idx]);

  a_wdone_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wdone_valid_r |-> (WTRK_W + 1)'(wdone_offset) < used && live_r[wdone_idx_r] &&
      !wdone_r[wdone_idx_r]);

  a_no_alloc_ack_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_valid_r && i_wack_valid |-> i_wack.idx != new_idx_r);

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ));

  // Chain of each ID: among its live bursts only the newest is the tail, an answered burst has
  // every older one answered, a burst is blocked while an older one is unanswered, and a blocked
  // burst's predecessor is the newest older one, live and unanswered until the cycle after its
  // answer
  wtrk_idx_t [WTRK_DEPTH-1:0] chain_age;
  logic      [WTRK_DEPTH-1:0] chain_ok;
  logic      [WTRK_DEPTH-1:0] has_younger;
  logic      [WTRK_DEPTH-1:0] pred_ok;

  always_comb begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      chain_age[e] = WTRK_W'(WTRK_W'(e) - head_idx);
    end
    has_younger = '0;
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      chain_ok[e] = 1'b1;
      pred_ok[e] = live_r[pred_r[e]] && id_r[pred_r[e]] == id_r[e] &&
          chain_age[pred_r[e]] < chain_age[e] &&
          (!answered_r[pred_r[e]] || (ld_valid_r && ld_index_r == pred_r[e]));
      for (int unsigned f = 0; f < WTRK_DEPTH; f++) begin
        if (f != e && live_r[e] && live_r[f] && id_r[f] == id_r[e] &&
            chain_age[f] < chain_age[e]) begin
          chain_ok[e] = chain_ok[e] && !tail_r[f] && (!answered_r[e] || answered_r[f]) &&
              (answered_r[f] || blocked_r[e]) &&
              (!blocked_r[e] || chain_age[pred_r[e]] >= chain_age[f]);
          has_younger[f] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < WTRK_DEPTH; e++) begin : g_chain
    a_chain_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_ok[e]);

    a_tail_newest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[e] && !has_younger[e] |-> tail_r[e]);

    a_pred_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[e] && blocked_r[e] |-> pred_ok[e]);
  end

  a_pick_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> !blocked_r[pick_index_r]);

  a_unblock_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_valid_r |-> live_r[ld_index_r] && answered_r[ld_index_r]);

  // Number each burst among the bursts of its ID; bursts of one ID are answered in that order
  localparam int unsigned SEQ_W = WTRK_W + 2;

  logic [(1<<S_ID_W)-1:0][SEQ_W-1:0] id_allocs_r;
  logic [(1<<S_ID_W)-1:0][SEQ_W-1:0] id_answers_r;
  logic [ WTRK_DEPTH-1:0][SEQ_W-1:0] seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_allocs_r  <= '0;
      id_answers_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        seq_r[o_alloc_idx]      <= id_allocs_r[i_alloc_id];
        id_allocs_r[i_alloc_id] <= id_allocs_r[i_alloc_id] + 1'b1;
      end
      if (b_load) begin
        id_answers_r[id_r[pick_index_r]] <= id_answers_r[id_r[pick_index_r]] + 1'b1;
      end
    end
  end

  a_id_answer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_load |-> id_answers_r[id_r[pick_index_r]] == seq_r[pick_index_r]);

  // Count the cycles with BREADY high in which each burst waits done and unblocked; one older
  // burst is answered in each of them, or the B queue drains, so the count stays within the
  // ring and the queue
  localparam int unsigned ANSWER_BOUND = WTRK_DEPTH + 2;
  localparam int unsigned WAIT_W = $clog2(ANSWER_BOUND + 2);

  logic [WTRK_DEPTH-1:0][WAIT_W-1:0] ready_wait_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      ready_wait_r[e] <= (ready_wait_r[e] + WAIT_W'(i_bready)) &
          {WAIT_W{i_rst_n && eligible[e] && !taking[e]}};
    end
  end

  for (genvar e = 0; e < WTRK_DEPTH; e++) begin : g_answer_bound
    a_answer_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ready_wait_r[e] <= WAIT_W'(ANSWER_BOUND));
  end
`endif

endmodule
