// Memory write issue

module pt_mem_wr_path
  import pt_pkg::*;
#(
  parameter int unsigned TABLE_DEPTH = 32,
  parameter int unsigned SLOT_W      = $clog2(TABLE_DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,

  // Write-backs from the slices
  input  logic      [MAX_SLICES-1:0] i_wb_valid,
  output logic      [MAX_SLICES-1:0] o_wb_ready,
  input  wb_entry_t [MAX_SLICES-1:0] i_wb,

  // Slices whose write waits for a read of its line to reach AR
  input logic [MAX_SLICES-1:0] i_rd_hold,

  // Outstanding-write table
  input  logic       [TABLE_DEPTH-1:0] i_table_valid,
  input  line_addr_t [TABLE_DEPTH-1:0] i_table_addr,
  input  logic                         i_table_free_avail,
  input  logic       [     SLOT_W-1:0] i_table_free_slot,
  output logic                         o_table_alloc,
  output line_addr_t                   o_table_alloc_addr,

  // AW channel
  output logic                    o_aw_valid,
  input  logic                    i_aw_ready,
  output logic       [M_ID_W-1:0] o_aw_id,
  output line_addr_t              o_aw_addr,
  output logic                    o_aw_poison,

  // W channel
  output logic                o_w_valid,
  input  logic                i_w_ready,
  output logic [M_DATA_W-1:0] o_w_data,
  output logic [M_STRB_W-1:0] o_w_strb,
  output logic                o_w_last,

  output logic o_idle
);

  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  typedef struct packed {
    slice_t            slice;
    logic [SLOT_W-1:0] slot;
    line_addr_t        addr;
    logic              poison;
    line_mask_t        mask;
    line_data_t        data;
  } wr_buf_t;

  logic       [MAX_SLICES-1:0][TABLE_DEPTH-1:0] wb_match;
  logic       [MAX_SLICES-1:0]                  wb_blocked;
  logic       [MAX_SLICES-1:0]                  wb_blocked_r;
  logic                                         accept_room;
  logic       [MAX_SLICES-1:0]                  grant;
  logic                                         accept;
  wr_buf_t                                      accept_entry;

  wr_buf_t    [ BUF_DEPTH-1:0]                  buf_r;
  logic       [ BUF_DEPTH-1:0]                  buf_valid_r;
  logic       [ BUF_DEPTH-1:0]                  aw_done_r;
  logic       [ BUF_DEPTH-1:0]                  w_done_r;
  logic       [     PTR_W-1:0]                  tail_r;
  logic       [     PTR_W-1:0]                  head_r;
  logic       [     PTR_W-1:0]                  aw_ptr_r;
  logic       [     PTR_W-1:0]                  w_ptr_r;
  logic                                         w_beat_r;
  logic       [   COUNT_W-1:0]                  count_r;
  logic                                         retire;
  logic                                         aw_fire;
  logic                                         aw_hold_r;
  logic                                         w_hold_r;
  logic                                         w_fire;
  line_data_t                                   w_line;
  line_mask_t                                   w_mask;

  // Hold a slice whose write-back hits a line still awaiting B. The compare is registered,
  // which is safe because the WBB presents its head's address at least one cycle before it
  // offers the head. A line is only ever in one slice, so an entry allocated in the compare
  // cycle is another slice's line, or the WBB's own popped head, which is never offered in
  // the next cycle. A slot released in the compare cycle blocks for one cycle more.
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_match
    for (genvar t = 0; t < TABLE_DEPTH; t++) begin : g_slot
      assign wb_match[s][t] = i_table_valid[t] && (i_table_addr[t] == i_wb[s].addr);
    end
    assign wb_blocked[s] = |wb_match[s];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_blocked_r <= '0;
    end else begin
      wb_blocked_r <= wb_blocked;
    end
  end

  // Arbitrate round-robin among slices
  assign accept_room = (count_r < COUNT_W'(BUF_DEPTH)) && i_table_free_avail;

  pt_rr_arb #(
    .N(MAX_SLICES)
  ) u_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_wb_valid & ~wb_blocked_r & ~i_rd_hold & {MAX_SLICES{accept_room}}),
    .i_advance(accept_room),
    .o_grant  (grant),
    .o_any    (accept)
  );

  assign o_wb_ready = grant;

  always_comb begin
    accept_entry      = '0;
    accept_entry.slot = i_table_free_slot;
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      if (grant[s]) begin
        accept_entry.slice  = slice_t'(s);
        accept_entry.addr   = i_wb[s].addr;
        accept_entry.poison = |i_wb[s].poison;
        accept_entry.mask   = i_wb[s].mask;
        accept_entry.data   = i_wb[s].data;
      end
    end
  end

  // Enter the line in the table at hand-off
  // The line is in the table from here, before its AW, so that a read issued
  // by the slice after the hand-off can never overtake it.
  assign o_table_alloc = accept;
  assign o_table_alloc_addr = accept_entry.addr;

  // Issue AW and W independently, both in buffer order
  // W never waits for AWREADY, because a subordinate may wait for W before it
  // takes AW.
  assign o_aw_valid = buf_valid_r[aw_ptr_r] && !aw_done_r[aw_ptr_r] && (i_mem_ready || aw_hold_r);
  assign o_aw_id = {buf_r[aw_ptr_r].slice, buf_r[aw_ptr_r].slot};
  assign o_aw_addr = buf_r[aw_ptr_r].addr;
  assign o_aw_poison = buf_r[aw_ptr_r].poison;
  assign o_w_valid = buf_valid_r[w_ptr_r] && !w_done_r[w_ptr_r] && (i_mem_ready || w_hold_r);
  assign w_line = buf_r[w_ptr_r].data;
  assign w_mask = buf_r[w_ptr_r].mask;
  assign o_w_data = w_beat_r ? w_line[LINE_W-1:HALF_W] : w_line[HALF_W-1:0];
  assign o_w_strb = w_beat_r ? w_mask[LINE_BYTES-1:M_STRB_W] : w_mask[M_STRB_W-1:0];
  assign o_w_last = w_beat_r;

  // Keep an offered AW valid until it is taken, and a W burst going until its last beat,
  // also when memory-ready falls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_hold_r <= 1'b0;
      w_hold_r  <= 1'b0;
    end else begin
      aw_hold_r <= o_aw_valid && !i_aw_ready;
      w_hold_r  <= o_w_valid && !(i_w_ready && o_w_last);
    end
  end

  assign aw_fire = o_aw_valid && i_aw_ready;
  assign w_fire  = o_w_valid && i_w_ready;
  assign retire  = buf_valid_r[head_r] && aw_done_r[head_r] && w_done_r[head_r];

  // Write the tail slot whenever it is free, so the hand-off strobe only sets its valid bit
  always_ff @(posedge i_clk) begin
    if (!buf_valid_r[tail_r]) begin
      buf_r[tail_r] <= accept_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_valid_r <= '0;
      aw_done_r   <= '0;
      w_done_r    <= '0;
      tail_r      <= '0;
      head_r      <= '0;
      aw_ptr_r    <= '0;
      w_ptr_r     <= '0;
      w_beat_r    <= 1'b0;
      count_r     <= '0;
    end else begin
      // Retire the oldest entry once both channels are done
      if (retire) begin
        buf_valid_r[head_r] <= 1'b0;
        aw_done_r[head_r]   <= 1'b0;
        w_done_r[head_r]    <= 1'b0;
        head_r              <= head_r + 1'b1;
      end

      if (accept) begin
        buf_valid_r[tail_r] <= 1'b1;
        tail_r              <= tail_r + 1'b1;
      end

      if (aw_fire) begin
        aw_done_r[aw_ptr_r] <= 1'b1;
        aw_ptr_r            <= aw_ptr_r + 1'b1;
      end

      if (w_fire) begin
        w_beat_r <= !w_beat_r;
        if (w_beat_r) begin
          w_done_r[w_ptr_r] <= 1'b1;
          w_ptr_r           <= w_ptr_r + 1'b1;
        end
      end

      count_r <= count_r + COUNT_W'(accept) - COUNT_W'(retire);
    end
  end

  assign o_idle = count_r == '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  initial begin
    assert (SLICE_W + SLOT_W == M_ID_W)
    else $fatal(1, "pt_mem_wr_path: write ID must be {slice, table slot}");
  end

  // Buffer occupancy
  a_accept_into_free :
  assert property (accept |-> !buf_valid_r[tail_r]);

  a_count_range :
  assert property (count_r <= COUNT_W'(BUF_DEPTH));

  a_aw_from_valid :
  assert property (aw_fire |-> buf_valid_r[aw_ptr_r]);

  a_w_from_valid :
  assert property (w_fire |-> buf_valid_r[w_ptr_r]);

  // A line enters the table only once, checked against the table as it is now
  a_accept_line_not_in_table :
  assert property (accept |-> (grant & wb_blocked) == '0);

  a_accept_not_held :
  assert property (accept |-> (grant & i_rd_hold) == '0);

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_check
    a_wb_stable :
    assert property (i_wb_valid[s] && !o_wb_ready[s] |=> i_wb_valid[s] && $stable(i_wb[s]));

    // The registered compare needs the head's address a cycle ahead
    a_wb_addr_ahead :
    assert property (i_wb_valid[s] |-> $past(i_wb[s].addr) == i_wb[s].addr);
  end
`endif

endmodule
