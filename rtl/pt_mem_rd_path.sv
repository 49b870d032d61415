// Memory read issue

module pt_mem_rd_path
  import pt_pkg::*;
#(
  parameter int unsigned TABLE_DEPTH = 32,
  parameter int unsigned SLOT_W      = $clog2(TABLE_DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,

  // Reads from the slices
  input  logic    [MAX_SLICES-1:0] i_rd_valid,
  output logic    [MAX_SLICES-1:0] o_rd_ready,
  input  mem_rd_t [MAX_SLICES-1:0] i_rd,

  // Outstanding-write table. A write enters it in the next free slot when the write path
  // takes a slice's offered line (one-hot), and a B releases its slot.
  input logic       [TABLE_DEPTH-1:0] i_table_valid,
  input line_addr_t [TABLE_DEPTH-1:0] i_table_addr,
  input logic       [ MAX_SLICES-1:0] i_wr_valid,
  input logic       [ MAX_SLICES-1:0] i_wr_take,
  input line_addr_t [ MAX_SLICES-1:0] i_wr_addr,
  input logic       [     SLOT_W-1:0] i_table_alloc_slot,
  input logic                         i_table_release,
  input logic       [     SLOT_W-1:0] i_table_release_slot,

  // Slices whose offered write must wait, because a read of its line waits for AR
  output logic [MAX_SLICES-1:0] o_wr_hold,

  // AR channel
  output logic                    o_ar_valid,
  input  logic                    i_ar_ready,
  output logic       [M_ID_W-1:0] o_ar_id,
  output line_addr_t              o_ar_addr,

  output logic o_idle
);

  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned ISSUE_DEPTH = 2;

  typedef struct packed {
    slice_t     slice;
    mshr_idx_t  idx;
    line_addr_t addr;
  } ar_entry_t;

  localparam int unsigned ISSUE_PTR_W = $clog2(ISSUE_DEPTH);

  typedef logic [TABLE_DEPTH-1:0] table_vec_t;

  table_vec_t                                    alloc_slot_vec;
  table_vec_t                                    release_vec;

  // Input queue of each slice: entries with their table match vectors
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] in_valid_r;
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] in_free_r;
  mem_rd_t    [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] in_r;
  table_vec_t [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] in_match_r;
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] in_blocked_r;
  logic       [ MAX_SLICES-1:0]                  in_head_r;
  logic       [ MAX_SLICES-1:0]                  in_tail_r;
  table_vec_t [ MAX_SLICES-1:0]                  new_table;
  table_vec_t [ MAX_SLICES-1:0]                  new_match;
  logic       [ MAX_SLICES-1:0]                  new_alloc;
  table_vec_t [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] kept_match;
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] kept_alloc;
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] kept_table;
  logic       [ MAX_SLICES-1:0]                  input_full;
  logic       [ MAX_SLICES-1:0]                  in_push;

  logic       [ MAX_SLICES-1:0]                  head_valid;
  mem_rd_t    [ MAX_SLICES-1:0]                  head;
  table_vec_t [ MAX_SLICES-1:0]                  head_match;
  logic       [ MAX_SLICES-1:0]                  head_pop;
  logic       [ MAX_SLICES-1:0]                  head_blocked_r;
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] in_blocked_nxt;

  logic       [ MAX_SLICES-1:0]                  park_valid_r;
  mem_rd_t    [ MAX_SLICES-1:0]                  park_r;
  table_vec_t [ MAX_SLICES-1:0]                  park_wait_r;
  logic       [ MAX_SLICES-1:0]                  park_clear_r;
  logic       [ MAX_SLICES-1:0]                  park_alloc;
  logic       [ MAX_SLICES-1:0]                  park_free;
  logic       [ MAX_SLICES-1:0]                  park_take;
  logic       [ MAX_SLICES-1:0]                  park_fill;

  // Compares with the slice's own offered write
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] entry_wr_same;
  logic       [ MAX_SLICES-1:0][INPUT_DEPTH-1:0] entry_wr_same_nxt;
  logic       [ MAX_SLICES-1:0]                  park_wr_same;
  logic       [ MAX_SLICES-1:0]                  head_wr_same;
  logic       [ MAX_SLICES-1:0]                  park_wr_same_r;
  logic       [ MAX_SLICES-1:0]                  head_wr_same_r;
  logic       [ MAX_SLICES-1:0]                  park_yield;
  logic       [ MAX_SLICES-1:0]                  head_yield;
  logic       [ MAX_SLICES-1:0]                  issue_wr_same;
  logic       [ MAX_SLICES-1:0]                  wr_hold_r;

  logic       [ MAX_SLICES-1:0]                  candidate;
  logic       [ MAX_SLICES-1:0]                  grant;
  logic                                          issue_room;
  logic                                          issue_push;
  logic                                          issue_pop;
  ar_entry_t                                     issue_in;
  ar_entry_t                                     issue_out;
  logic                                          issue_valid;
  logic                                          ar_hold_r;
  logic                                          issue_full;
  ar_entry_t  [ISSUE_DEPTH-1:0]                  issue_r;
  logic       [ISSUE_DEPTH-1:0]                  issue_valid_r;
  logic       [ISSUE_PTR_W-1:0]                  issue_head_r;
  logic       [ISSUE_PTR_W-1:0]                  issue_tail_r;

  // Decode the slots allocated and released in this cycle
  assign alloc_slot_vec = table_vec_t'(1) << i_table_alloc_slot;
  assign release_vec    = i_table_release ? (table_vec_t'(1) << i_table_release_slot) : '0;

  // Test whether a match is left once the released slot goes. Any other slot differs from the
  // released one in some bit of its number, so the halves of the match are ORed by each bit
  // ahead of the B, and BID only selects among them.
  function automatic logic keeps_match(input table_vec_t match, input logic rel,
                                       input logic [SLOT_W-1:0] slot);
    logic [SLOT_W-1:0] other;
    for (int unsigned b = 0; b < SLOT_W; b++) begin
      logic half0;
      logic half1;
      half0 = 1'b0;
      half1 = 1'b0;
      for (int unsigned t = 0; t < TABLE_DEPTH; t++) begin
        if (((t >> b) & 1) == 0) half0 |= match[t];
        else half1 |= match[t];
      end
      other[b] = slot[b] ? half0 : half1;
    end
    return rel ? (other != '0) : (match != '0);
  endfunction

  // Compare an address with every slice's offered write, which comes from a flop, so the late
  // take of the write path only selects the result
  function automatic logic takes_line(input line_addr_t addr, input logic [MAX_SLICES-1:0] take,
                                      input line_addr_t [MAX_SLICES-1:0] wr_addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned w = 0; w < MAX_SLICES; w++) begin
      hit |= take[w] && (wr_addr[w] == addr);
    end
    return hit;
  endfunction

  // Compare each read with the table when it enters, and keep the compare current: a write of
  // its line sets the write's slot as it enters the table, and each B clears its slot. The
  // arbitration then starts from flops.
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_input
    // Compare an entering read
    assign new_alloc[s] = takes_line(i_rd[s].addr, i_wr_take, i_wr_addr);
    for (genvar t = 0; t < TABLE_DEPTH; t++) begin : g_match
      assign new_table[s][t] = i_table_valid[t] && (i_table_addr[t] == i_rd[s].addr);
    end
    assign new_match[s] = (new_table[s] & ~release_vec) | (new_alloc[s] ? alloc_slot_vec : '0);

    // Follow the table for held reads
    for (genvar e = 0; e < INPUT_DEPTH; e++) begin : g_entry
      assign kept_alloc[s][e] = takes_line(in_r[s][e].addr, i_wr_take, i_wr_addr);
      assign kept_table[s][e] = keeps_match(
          in_match_r[s][e], i_table_release, i_table_release_slot
      );
      assign kept_match[s][e] = (in_match_r[s][e] & ~release_vec) |
          (kept_alloc[s][e] ? alloc_slot_vec : '0);
    end

    assign input_full[s] = &in_valid_r[s];
    assign o_rd_ready[s] = !input_full[s];
    assign in_push[s]    = i_rd_valid[s] && o_rd_ready[s];

    assign head_valid[s] = in_valid_r[s] != '0;
    assign head[s]       = in_r[s][in_head_r[s]];
    assign head_match[s] = in_match_r[s][in_head_r[s]];

    // Follow the table for the parked read
    assign park_alloc[s] = takes_line(park_r[s].addr, i_wr_take, i_wr_addr);

    // Release a parked read once every write of its line has its B
    assign park_free[s]  = park_valid_r[s] && park_clear_r[s];
    assign park_fill[s]  = head_valid[s] && head_blocked_r[s] && !park_valid_r[s];

    // Compare the held reads with the slice's own offered write, as a line lives in one slice
    for (genvar e = 0; e < INPUT_DEPTH; e++) begin : g_same
      assign entry_wr_same[s][e] = in_r[s][e].addr == i_wr_addr[s];
      assign entry_wr_same_nxt[s][e] = in_free_r[s][e] ? (i_rd[s].addr == i_wr_addr[s]) :
          entry_wr_same[s][e];
    end
    assign park_wr_same[s] = park_r[s].addr == i_wr_addr[s];
    assign head_wr_same[s] = entry_wr_same[s][in_head_r[s]];

    // Let a read that is free to go wait while its slice offers a write of the same line. The
    // write may be taken in this very cycle, and the read then waits for its B. The compare
    // is a cycle old, which holds because the WBB shows its head's line a cycle before it
    // offers it.
    assign park_yield[s] = i_wr_valid[s] && park_wr_same_r[s];
    assign head_yield[s] = i_wr_valid[s] && head_wr_same_r[s];

    // Parked read first, because it is older than the head
    assign candidate[s]  = park_free[s] ? !park_yield[s] :
        (head_valid[s] && !head_blocked_r[s] && !head_yield[s]);
    assign park_take[s] = grant[s] && park_free[s];
    assign head_pop[s] = park_fill[s] || (grant[s] && !park_free[s]);
  end

  // Register each slice's requests. A free entry loads the request and its compare in every
  // cycle, so the push reaches only the valid bits. The free bits copy the valid bits for
  // those loads alone, to keep the load of the valid bits small.
  always_comb begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      for (int unsigned e = 0; e < INPUT_DEPTH; e++) begin
        if (in_free_r[s][e]) begin
          in_blocked_nxt[s][e] = keeps_match(new_table[s], i_table_release, i_table_release_slot) ||
              new_alloc[s];
        end else begin
          in_blocked_nxt[s][e] = kept_table[s][e] || kept_alloc[s][e];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      for (int unsigned e = 0; e < INPUT_DEPTH; e++) begin
        in_blocked_r[s][e] <= in_blocked_nxt[s][e];
        if (in_free_r[s][e]) begin
          in_r[s][e]       <= i_rd[s];
          in_match_r[s][e] <= new_match[s];
        end else begin
          in_match_r[s][e] <= kept_match[s][e];
        end
      end
    end
  end

  // Keep the head's blocked bit in its own flop, so the arbitration does not wait for the head
  // pointer's mux. The pop comes late from the grant, so it only picks between the entries.
  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      head_blocked_r[s] <= in_blocked_nxt[s][in_head_r[s]^head_pop[s]];
    end
  end

  // Register the compares with the offered write for the next cycle's head and parked read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wr_same_r <= '0;
      park_wr_same_r <= '0;
    end else begin
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        head_wr_same_r[s] <= entry_wr_same_nxt[s][in_head_r[s]^head_pop[s]];
        park_wr_same_r[s] <= park_valid_r[s] ? park_wr_same[s] : head_wr_same[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
      in_free_r  <= '1;
      in_head_r  <= '0;
      in_tail_r  <= '0;
    end else begin
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        if (head_pop[s]) begin
          in_valid_r[s][in_head_r[s]] <= 1'b0;
          in_free_r[s][in_head_r[s]]  <= 1'b1;
          in_head_r[s]                <= !in_head_r[s];
        end
        if (in_push[s]) begin
          in_valid_r[s][in_tail_r[s]] <= 1'b1;
          in_free_r[s][in_tail_r[s]]  <= 1'b0;
          in_tail_r[s]                <= !in_tail_r[s];
        end
      end
    end
  end

  // Hold one blocked read per slice aside so that later reads keep flowing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= '0;
      park_wait_r  <= '0;
      park_clear_r <= '0;
    end else begin
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        if (park_fill[s]) begin
          park_valid_r[s] <= 1'b1;
        end else if (park_take[s]) begin
          park_valid_r[s] <= 1'b0;
        end

        // Keep the parked vector current as the input queue does, so a write of the line that
        // enters while the read is parked holds it too. An empty parking slot follows the head
        // in every cycle, so the valid bit selects and the late fill does not reach the vector.
        park_wait_r[s] <= park_valid_r[s] ?
            ((park_wait_r[s] & ~release_vec) | (park_alloc[s] ? alloc_slot_vec : '0)) :
            kept_match[s][in_head_r[s]];
        park_clear_r[s] <= park_valid_r[s] ? !(keeps_match(
            park_wait_r[s], i_table_release, i_table_release_slot
        ) || park_alloc[s]) : !(kept_table[s][in_head_r[s]] || kept_alloc[s][in_head_r[s]]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      if (park_fill[s]) begin
        park_r[s] <= head[s];
      end
    end
  end

  // Arbitrate round-robin among slices
  assign issue_room = !issue_full;

  pt_rr_arb #(
    .N(MAX_SLICES)
  ) u_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (candidate & {MAX_SLICES{issue_room}}),
    .i_advance(issue_room),
    .o_grant  (grant),
    .o_any    (issue_push)
  );


  always_comb begin
    issue_in = '0;
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      if (grant[s]) begin
        issue_in.slice = slice_t'(s);
        issue_in.idx   = park_free[s] ? park_r[s].idx : head[s].idx;
        issue_in.addr  = park_free[s] ? park_r[s].addr : head[s].addr;
      end
    end
  end

  // Queue reads for AR. The free tail entry loads in every cycle, so the late push reaches
  // only the valid bits and pointers.
  assign issue_pop   = o_ar_valid && i_ar_ready;
  assign issue_valid = issue_valid_r != '0;
  assign issue_full  = &issue_valid_r;
  assign issue_out   = issue_r[issue_head_r];

  always_ff @(posedge i_clk) begin
    if (!issue_valid_r[issue_tail_r]) begin
      issue_r[issue_tail_r] <= issue_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= '0;
      issue_head_r  <= '0;
      issue_tail_r  <= '0;
    end else begin
      if (issue_pop) begin
        issue_valid_r[issue_head_r] <= 1'b0;
        issue_head_r                <= issue_head_r + 1'b1;
      end
      if (issue_push) begin
        issue_valid_r[issue_tail_r] <= 1'b1;
        issue_tail_r                <= issue_tail_r + 1'b1;
      end
    end
  end

  // Hold a slice's offered write while a read of its line waits for AR, because that read can
  // no longer wait for the write's B. The read granted in this cycle counts, and a popped
  // read holds for one cycle more.
  always_comb begin
    issue_wr_same = '0;
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      for (int unsigned e = 0; e < ISSUE_DEPTH; e++) begin
        if (issue_valid_r[e] && issue_r[e].slice == slice_t'(s) &&
            issue_r[e].addr == i_wr_addr[s]) begin
          issue_wr_same[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_hold_r <= '0;
    end else begin
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        wr_hold_r[s] <= issue_wr_same[s] ||
            (grant[s] && (park_free[s] ? park_wr_same[s] : head_wr_same[s]));
      end
    end
  end

  assign o_wr_hold = wr_hold_r;

  // Keep an offered AR valid until it is taken, also when memory-ready falls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_hold_r <= 1'b0;
    end else begin
      ar_hold_r <= o_ar_valid && !i_ar_ready;
    end
  end

  // Drive AR with ID {slice, MSHR}
  assign o_ar_valid = issue_valid && (i_mem_ready || ar_hold_r);
  assign o_ar_id    = {issue_out.slice, issue_out.idx};
  assign o_ar_addr  = issue_out.addr;

  assign o_idle     = (in_valid_r == '0) && (park_valid_r == '0) && !issue_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // The table compare of an address, made now
  function automatic table_vec_t table_match(input line_addr_t addr);
    table_vec_t match;
    for (int unsigned t = 0; t < TABLE_DEPTH; t++) begin
      match[t] = i_table_valid[t] && (i_table_addr[t] == addr);
    end
    return match;
  endfunction

  // Parking and slice handshakes
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_check
    a_park_only_when_blocked :
    assert property (park_fill[s] |-> !grant[s]);

    a_one_table_match :
    assert property ($onehot0(head_match[s]));

    a_rd_stable :
    assert property (i_rd_valid[s] && !o_rd_ready[s] |=> i_rd_valid[s] && $stable(i_rd[s]));

    // Input queue: in order, pushed into a free entry, popped from the head
    a_in_push_free :
    assert property (in_push[s] |-> !in_valid_r[s][in_tail_r[s]]);

    a_in_pop_valid :
    assert property (head_pop[s] |-> head_valid[s]);

    a_in_head_oldest :
    assert property (in_valid_r[s] != '0 |-> in_valid_r[s][in_head_r[s]]);

    a_in_free :
    assert property (in_free_r[s] == ~in_valid_r[s]);

    a_head_blocked :
    assert property (head_valid[s] |-> head_blocked_r[s] == in_blocked_r[s][in_head_r[s]]);

    // The held compare of every entry is the compare with the table as it stands
    for (genvar e = 0; e < INPUT_DEPTH; e++) begin : g_entry
      a_in_match_current :
      assert property (in_valid_r[s][e] |-> in_match_r[s][e] == table_match(
          in_r[s][e].addr
      ) && in_blocked_r[s][e] == (in_match_r[s][e] != '0));
    end

    // The parked read's vector is also the compare with the table as it stands
    a_park_match_current :
    assert property (park_valid_r[s] |-> park_wait_r[s] == table_match(
        park_r[s].addr
    ) && park_clear_r[s] == (park_wait_r[s] == '0));

    // The registered compares with the offered write hold whenever the write is offered
    a_head_wr_same :
    assert property (head_valid[s] && i_wr_valid[s] |-> head_wr_same_r[s] == head_wr_same[s]);

    a_park_wr_same :
    assert property (park_valid_r[s] && i_wr_valid[s] |-> park_wr_same_r[s] == park_wr_same[s]);

    // A read that is granted leaves no offered write of its line behind
    a_grant_no_wr_same :
    assert property (grant[s] && i_wr_valid[s] |->
        !(park_free[s] ? park_wr_same[s] : head_wr_same[s]));

    // Only a read that a write blocks is parked, and only an unblocked read is granted
    a_park_fill_blocked :
    assert property (park_fill[s] |-> head_match[s] != '0);

    a_grant_unblocked :
    assert property (grant[s] && !park_free[s] |-> head_valid[s] && head_match[s] == '0);
  end

  // Issue queue: in order, pushed into a free entry, popped from the head
  a_issue_push_free :
  assert property (issue_push |-> !issue_valid_r[issue_tail_r]);

  a_issue_pop_valid :
  assert property (issue_pop |-> issue_valid_r[issue_head_r]);

  a_issue_head_oldest :
  assert property (issue_valid |-> issue_valid_r[issue_head_r]);

  // A read waiting for AR has no write of its line in the table, and its slice's write of
  // that line is held
  for (genvar e = 0; e < ISSUE_DEPTH; e++) begin : g_issue_check
    a_issue_unwritten :
    assert property (issue_valid_r[e] |-> table_match(issue_r[e].addr) == '0);

    a_issue_holds_write :
    assert property (issue_valid_r[e] && i_wr_valid[issue_r[e].slice] &&
        i_wr_addr[issue_r[e].slice] == issue_r[e].addr |-> wr_hold_r[issue_r[e].slice]);
  end

  initial begin
    assert (SLICE_W + MSHR_W == M_ID_W)
    else $fatal(1, "pt_mem_rd_path: read ID must be {slice, MSHR}");
  end
`endif

endmodule
