// Write tracker answer bound

// A burst is ready for its answer once the tracker holds it done and unblocked: its W beats
// are in, every line it sent is committed and every older burst of its ID is answered. The
// harness follows one entry, chosen freely, and counts the cycles with BREADY high in which
// it waits ready. Each such cycle either puts an older burst into the B queue or drains the
// queue, so the count is bounded by the older bursts and the queue depth.
module wtrk_live_props
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic                          i_clk,
  input logic                          i_rst_n,
  input logic                          i_alloc_valid,
  input wtrk_idx_t                     o_alloc_idx,
  input logic                          o_full,
  input logic                          i_wdone_valid,
  input wtrk_idx_t                     i_wdone_idx,
  input burst_lines_t                  i_wdone_sent,
  input logic                          i_wack_valid,
  input wr_ack_t                       i_wack,
  input logic                          i_bready,
  input logic                          b_load,
  input logic                          b_full,
  input logic                          pick_valid_r,
  input wtrk_idx_t                     pick_index_r,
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
  input logic         [WTRK_DEPTH-1:0] eligible,
  input burst_lines_t [WTRK_DEPTH-1:0] sent_r,
  input burst_lines_t [WTRK_DEPTH-1:0] acked_r
);

  localparam int unsigned BOUND = WTRK_DEPTH + 2;
  localparam int unsigned WAIT_W = 8;

  logic                                      started_r = 1'b0;
  logic         [WTRK_DEPTH-1:0]             held_r;
  logic         [WTRK_DEPTH-1:0]             young_r;
  logic         [WTRK_DEPTH-1:0]             ended_r;
  burst_lines_t [WTRK_DEPTH-1:0]             ended_sent_r;
  burst_lines_t [WTRK_DEPTH-1:0]             commits_r;
  wtrk_idx_t                                 watch;
  logic         [    WAIT_W-1:0]             wait_r;
  logic                                      watch_load;

  // Ring view
  wtrk_idx_t                                 head_idx;
  logic         [      WTRK_W:0]             used;
  logic         [WTRK_DEPTH-1:0]             in_ring;
  logic         [WTRK_DEPTH-1:0]             pending;
  logic         [WTRK_DEPTH-1:0][WTRK_W-1:0] age;
  logic         [WTRK_DEPTH-1:0]             older;
  logic         [    WAIT_W-1:0]             older_count;
  logic         [    WAIT_W-1:0]             queue_count;
  logic                                      pick_older;
  logic         [    WAIT_W-1:0]             budget;

  // Hold an entry, chosen freely at the start
  always_ff @(posedge i_clk) watch <= watch;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment, as for the order proof: reset first; allocate with room; end the W beats of
  // a held burst once, a cycle after its allocation or later, with at least the lines already
  // committed; commit only lines sent by a held burst, after its allocation is written
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_alloc_valid || !o_full);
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
    end else begin
      young_r <= '0;
      for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
        if (i_alloc_valid && o_alloc_idx == WTRK_W'(e)) begin
          held_r[e]    <= 1'b1;
          young_r[e]   <= 1'b1;
          ended_r[e]   <= 1'b0;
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
            held_r[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Count the cycles with BREADY high in which the chosen entry waits ready
  assign watch_load = b_load && pick_index_r == watch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !eligible[watch] || watch_load) begin
      wait_r <= '0;
    end else if (i_bready) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // Place every entry in the ring, and count the unanswered bursts older than the chosen
  // one and the answers in the B queue
  assign head_idx = head_ptr_r[WTRK_W-1:0];
  assign used     = alloc_ptr_r - head_ptr_r;

  always_comb begin
    older_count = '0;
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      age[e]     = WTRK_W'(WTRK_W'(e) - head_idx);
      in_ring[e] = (WTRK_W + 1)'(age[e]) < used;
      pending[e] = new_valid_r && new_idx_r == WTRK_W'(e);
    end
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      older[e]    = in_ring[e] && !pending[e] && !answered_r[e] && age[e] < age[watch];
      older_count = older_count + WAIT_W'(older[e]);
    end
  end

  assign queue_count = WAIT_W'(u_b_fifo.count_r);
  assign pick_older = pick_valid_r && age[pick_index_r] <= age[watch];
  assign budget   = wait_r + older_count + queue_count + WAIT_W'(!pick_older) +
      WAIT_W'(queue_count == '0);

  // Ring invariants: the ring holds exactly the live entries and the one being written, and
  // the harness follows the entries' W ends and commits
  logic [WTRK_DEPTH-1:0] ending;
  logic [WTRK_DEPTH-1:0] entry_ok;
  logic                  ring_ok;

  always_comb begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      ending[e] = wdone_valid_r && wdone_idx_r == WTRK_W'(e);
      entry_ok[e] = live_r[e] == (in_ring[e] && !pending[e]) &&
          held_r[e] == (in_ring[e] && (pending[e] || !answered_r[e])) &&
          (!pending[e] || (!ended_r[e] && commits_r[e] == '0 && young_r[e])) &&
          (!young_r[e] || pending[e]) &&
          (!live_r[e] || acked_r[e] == commits_r[e]) &&
          (!live_r[e] || wdone_r[e] == (ended_r[e] && !ending[e])) &&
          (!live_r[e] || !wdone_r[e] ||
           (sent_r[e] == ended_sent_r[e] && acked_r[e] <= sent_r[e])) &&
          (!live_r[e] || done_r[e] == (wdone_r[e] && acked_r[e] == sent_r[e])) &&
          (!in_ring[e] || !ended_r[e] || commits_r[e] <= ended_sent_r[e]);
    end
    ring_ok = queue_count <= WAIT_W'(2) && used <= (WTRK_W + 1)'(WTRK_DEPTH) &&
        o_full == (used == (WTRK_W + 1)'(WTRK_DEPTH)) &&
        (!new_valid_r ||
         (in_ring[new_idx_r] && WTRK_W'(new_idx_r + 1'b1) == alloc_ptr_r[WTRK_W-1:0])) &&
        (!pick_valid_r ||
         (live_r[pick_index_r] && !answered_r[pick_index_r] && done_r[pick_index_r])) &&
        (!wdone_valid_r ||
         (live_r[wdone_idx_r] && !answered_r[wdone_idx_r] && !wdone_r[wdone_idx_r] &&
          ended_r[wdone_idx_r] && wdone_sent_r == ended_sent_r[wdone_idx_r]));
  end

  // The ring task proves the ring invariants alone; the bound task takes them as proved and
  // proves the bound, which keeps each induction small
`ifdef WTRK_LIVE_RING
  a_ring :
  assert property (@(posedge i_clk) !i_rst_n || ring_ok);

  for (genvar e = 0; e < WTRK_DEPTH; e++) begin : g_entry
    a_entry :
    assert property (@(posedge i_clk) !i_rst_n || entry_ok[e]);
  end
`else
  a_ring :
  assume property (@(posedge i_clk) !i_rst_n || ring_ok);

  for (genvar e = 0; e < WTRK_DEPTH; e++) begin : g_entry
    a_entry :
    assume property (@(posedge i_clk) !i_rst_n || entry_ok[e]);
  end

  // A ready burst is put in the B queue within BOUND cycles with BREADY high
  a_answer_bound :
  assert property (@(posedge i_clk) !i_rst_n || wait_r <= WAIT_W'(BOUND));

  // The budget falls or holds while the chosen entry waits
  a_budget :
  assert property (@(posedge i_clk) !i_rst_n || !eligible[watch] || budget <= WAIT_W'(BOUND));
  a_idle_wait :
  assert property (@(posedge i_clk) !i_rst_n || eligible[watch] || wait_r == '0);
`endif

endmodule

bind pt_wtrk wtrk_live_props u_live (.*);
