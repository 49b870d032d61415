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
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic                       i_alloc_valid,
  input logic                       o_full,
  input logic                       i_bready,
  input logic                       b_load,
  input logic                       pick_valid_r,
  input wtrk_idx_t                  pick_index_r,
  input logic                       new_valid_r,
  input wtrk_idx_t                  new_idx_r,
  input logic      [      WTRK_W:0] alloc_ptr_r,
  input logic      [      WTRK_W:0] head_ptr_r,
  input logic      [WTRK_DEPTH-1:0] live_r,
  input logic      [WTRK_DEPTH-1:0] answered_r,
  input logic      [WTRK_DEPTH-1:0] eligible
);

  localparam int unsigned BOUND = WTRK_DEPTH + 2;
  localparam int unsigned WAIT_W = 8;

  logic                                   started_r = 1'b0;
  wtrk_idx_t                              watch;
  logic      [    WAIT_W-1:0]             wait_r;
  logic                                   watch_load;

  // Ring view
  wtrk_idx_t                              head_idx;
  logic      [      WTRK_W:0]             used;
  logic      [WTRK_DEPTH-1:0]             in_ring;
  logic      [WTRK_DEPTH-1:0]             pending;
  logic      [WTRK_DEPTH-1:0][WTRK_W-1:0] age;
  logic      [WTRK_DEPTH-1:0]             older;
  logic      [WTRK_DEPTH-1:0]             older_r;
  logic      [WTRK_DEPTH-1:0]             taking;
  logic      [    WAIT_W-1:0]             older_count;
  logic      [    WAIT_W-1:0]             queue_count;
  logic                                   pick_older;
  logic      [    WAIT_W-1:0]             budget;

  // Hold an entry, chosen freely at the start
  always_ff @(posedge i_clk) watch <= watch;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment: reset first, and allocate with room. The W ends and commits are left free,
  // because a burst that stops being ready only restarts its count.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_alloc_valid || !o_full);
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
      older_count = older_count + WAIT_W'(older_r[e]);
    end
  end

  // Keep the unanswered bursts older than the chosen entry, from its allocation on
  assign taking = b_load ? WTRK_DEPTH'(1) << pick_index_r : '0;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid && alloc_ptr_r[WTRK_W-1:0] == watch) begin
      older_r <= in_ring & (pending | ~answered_r) & ~taking;
    end else begin
      older_r <= older_r & ~taking;
    end
  end

  assign queue_count = WAIT_W'(u_b_fifo.count_r);
  assign pick_older = pick_valid_r && age[pick_index_r] <= age[watch];
  assign budget = wait_r + older_count + queue_count + WAIT_W'(!pick_older) +
      WAIT_W'(queue_count == '0);

  // Follow whether the chosen entry waited ready in the previous cycle, after which the pick
  // is it or an older burst
  logic was_ready_r;

  always_ff @(posedge i_clk) begin
    was_ready_r <= i_rst_n && eligible[watch] && !watch_load;
  end

  // Ring invariants: the ring holds exactly the live entries and the one being written, the
  // kept set of older bursts is exact, the pick is a live entry, and after a cycle in which
  // the chosen entry waited ready the pick is no younger than it
  logic [WTRK_DEPTH-1:0] entry_ok;
  logic                  ring_ok;

  always_comb begin
    for (int unsigned e = 0; e < WTRK_DEPTH; e++) begin
      entry_ok[e] = live_r[e] == (in_ring[e] && !pending[e]) &&
          (!in_ring[watch] || older_r[e] == older[e]);
    end
    ring_ok = queue_count <= WAIT_W'(2) && used <= (WTRK_W + 1)'(WTRK_DEPTH) &&
        o_full == (used == (WTRK_W + 1)'(WTRK_DEPTH)) &&
        (!new_valid_r ||
         (in_ring[new_idx_r] && WTRK_W'(new_idx_r + 1'b1) == alloc_ptr_r[WTRK_W-1:0])) &&
        (!pick_valid_r || (live_r[pick_index_r] && !answered_r[pick_index_r])) &&
        (!was_ready_r || pick_older);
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

  // The budget falls or holds while the chosen entry counts
  a_budget :
  assert property (@(posedge i_clk) !i_rst_n || (!eligible[watch] && wait_r == '0) ||
      budget <= WAIT_W'(BOUND));
  a_wait_live :
  assert property (@(posedge i_clk) !i_rst_n || wait_r == '0 ||
      (live_r[watch] && !answered_r[watch]));
`endif

endmodule

bind pt_wtrk wtrk_live_props u_live (.*);
