// Memory port ordering proof harness

// The harness joins the outstanding-write table and the read and write paths as the memory
// port does, with a table of TABLE_DEPTH slots in place of the port's 32.
module mem_order_check
  import pt_pkg::*;
#(
  parameter int unsigned TABLE_DEPTH = 4,
  parameter int unsigned SLOT_W      = $clog2(TABLE_DEPTH)
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic                       i_mem_ready,
  input logic      [MAX_SLICES-1:0] i_rd_valid,
  input mem_rd_t   [MAX_SLICES-1:0] i_rd,
  input logic      [MAX_SLICES-1:0] i_wb_valid,
  input wb_entry_t [MAX_SLICES-1:0] i_wb,
  input logic                       i_ar_ready,
  input logic                       i_aw_ready,
  input logic                       i_w_ready,
  input logic                       i_b_valid,
  input logic      [    SLOT_W-1:0] i_b_slot
);

  logic       [ MAX_SLICES-1:0] rd_ready;
  logic       [ MAX_SLICES-1:0] wb_ready;
  logic       [TABLE_DEPTH-1:0] table_valid;
  line_addr_t [TABLE_DEPTH-1:0] table_addr;
  logic                         table_empty;
  logic                         table_free_avail;
  logic       [     SLOT_W-1:0] table_free_slot;
  logic                         table_alloc;
  line_addr_t                   table_alloc_addr;
  logic                         ar_valid;
  logic       [     M_ID_W-1:0] ar_id;
  line_addr_t                   ar_addr;
  logic                         aw_valid;
  logic       [     M_ID_W-1:0] aw_id;
  line_addr_t                   aw_addr;
  logic                         aw_poison;
  logic                         w_valid;
  logic       [   M_DATA_W-1:0] w_data;
  logic       [   M_STRB_W-1:0] w_strb;
  logic                         w_last;
  logic                         rd_idle;
  line_addr_t [ MAX_SLICES-1:0] wb_addr;
  logic                         wr_idle;

  pt_mem_wr_table #(
    .DEPTH (TABLE_DEPTH),
    .SLOT_W(SLOT_W)
  ) u_table (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (table_alloc),
    .i_alloc_addr  (table_alloc_addr),
    .o_free_avail  (table_free_avail),
    .o_free_slot   (table_free_slot),
    .i_release     (i_b_valid),
    .i_release_slot(i_b_slot),
    .o_valid       (table_valid),
    .o_addr        (table_addr),
    .o_empty       (table_empty)
  );

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_wb_addr
    assign wb_addr[s] = i_wb[s].addr;
  end

  pt_mem_rd_path #(
    .TABLE_DEPTH(TABLE_DEPTH),
    .SLOT_W     (SLOT_W)
  ) u_rd (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_mem_ready         (i_mem_ready),
    .i_rd_valid          (i_rd_valid),
    .o_rd_ready          (rd_ready),
    .i_rd                (i_rd),
    .i_table_valid       (table_valid),
    .i_table_addr        (table_addr),
    .i_wr_take           (wb_ready),
    .i_wr_addr           (wb_addr),
    .i_table_alloc_slot  (table_free_slot),
    .i_table_release     (i_b_valid),
    .i_table_release_slot(i_b_slot),
    .o_ar_valid          (ar_valid),
    .i_ar_ready          (i_ar_ready),
    .o_ar_id             (ar_id),
    .o_ar_addr           (ar_addr),
    .o_idle              (rd_idle)
  );

  pt_mem_wr_path #(
    .TABLE_DEPTH(TABLE_DEPTH),
    .SLOT_W     (SLOT_W)
  ) u_wr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_mem_ready       (i_mem_ready),
    .i_wb_valid        (i_wb_valid),
    .o_wb_ready        (wb_ready),
    .i_wb              (i_wb),
    .i_table_valid     (table_valid),
    .i_table_addr      (table_addr),
    .i_table_free_avail(table_free_avail),
    .i_table_free_slot (table_free_slot),
    .o_table_alloc     (table_alloc),
    .o_table_alloc_addr(table_alloc_addr),
    .o_aw_valid        (aw_valid),
    .i_aw_ready        (i_aw_ready),
    .o_aw_id           (aw_id),
    .o_aw_addr         (aw_addr),
    .o_aw_poison       (aw_poison),
    .o_w_valid         (w_valid),
    .i_w_ready         (i_w_ready),
    .o_w_data          (w_data),
    .o_w_strb          (w_strb),
    .o_w_last          (w_last),
    .o_idle            (wr_idle)
  );

  logic                         started_r = 1'b0;
  line_addr_t                   chosen;
  slice_t                       chosen_slice;
  logic                         rd_chosen;
  logic                         wb_chosen;
  logic                         ar_chosen;
  logic                         aw_chosen;
  logic                         b_chosen;
  logic       [ MAX_SLICES-1:0] wb_wait_r;
  wb_entry_t  [ MAX_SLICES-1:0] wb_last_r;
  logic       [ MAX_SLICES-1:0] wb_taken_r;
  logic       [ MAX_SLICES-1:0] rd_wait_r;
  mem_rd_t    [ MAX_SLICES-1:0] rd_last_r;
  logic       [TABLE_DEPTH-1:0] aw_out_r;
  logic                         wr_pend_r;
  logic                         wr_issued_r;
  logic       [     SLOT_W-1:0] wr_slot_r;
  logic                         rd_live_r;
  logic                         rd_behind_r;

  // Hold a line and its slice, chosen freely at the start
  always_ff @(posedge i_clk) begin
    chosen       <= chosen;
    chosen_slice <= chosen_slice;
  end

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Handshakes on the chosen line
  assign rd_chosen = i_rd_valid[chosen_slice] && rd_ready[chosen_slice] &&
      i_rd[chosen_slice].addr == chosen;
  assign wb_chosen = i_wb_valid[chosen_slice] && wb_ready[chosen_slice] &&
      i_wb[chosen_slice].addr == chosen;
  assign ar_chosen = ar_valid && i_ar_ready && ar_addr == chosen;
  assign aw_chosen = aw_valid && i_aw_ready && aw_addr == chosen;
  assign b_chosen = i_b_valid && wr_pend_r && i_b_slot == wr_slot_r;

  // Environment: reset first; slices hold an offer until it is taken, show a write-back's
  // line a cycle before offering it and pause after a hand-off; a line lives in one slice
  // with at most one read in flight; B answers only an issued write
  always_ff @(posedge i_clk) begin
    wb_wait_r  <= i_wb_valid & ~wb_ready;
    wb_last_r  <= i_wb;
    wb_taken_r <= i_wb_valid & wb_ready;
    rd_wait_r  <= i_rd_valid & ~rd_ready;
    rd_last_r  <= i_rd;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        assume (!wb_wait_r[s] || (i_wb_valid[s] && i_wb[s] == wb_last_r[s]));
        assume (!i_wb_valid[s] || i_wb[s].addr == wb_last_r[s].addr);
        assume (!wb_taken_r[s] || !i_wb_valid[s]);
        assume (!rd_wait_r[s] || (i_rd_valid[s] && i_rd[s] == rd_last_r[s]));
      end
    end
    // Keep to two slices, four lines and zero data, to bound the search
    assume (chosen_slice < slice_t'(2));
    assume (i_rd_valid[MAX_SLICES-1:2] == '0);
    assume (i_wb_valid[MAX_SLICES-1:2] == '0);
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      assume (i_rd[s].addr[LINE_ADDR_W-1:2] == chosen[LINE_ADDR_W-1:2]);
      assume (i_wb[s].addr[LINE_ADDR_W-1:2] == chosen[LINE_ADDR_W-1:2]);
      assume (i_wb[s].data == '0);
      assume (slice_t'(s) == chosen_slice || !i_rd_valid[s] || i_rd[s].addr != chosen);
      assume (slice_t'(s) == chosen_slice || !i_wb_valid[s] || i_wb[s].addr != chosen);
    end
    assume (!rd_chosen || !rd_live_r);
    assume (!i_b_valid || aw_out_r[i_b_slot]);
  end

  // Follow issued writes, the chosen line's write from hand-off to B, and its read from
  // hand-off to AR, marked when a write of the line was handed off before or with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_out_r    <= '0;
      wr_pend_r   <= 1'b0;
      wr_issued_r <= 1'b0;
      rd_live_r   <= 1'b0;
      rd_behind_r <= 1'b0;
    end else begin
      for (int unsigned t = 0; t < TABLE_DEPTH; t++) begin
        if (aw_valid && i_aw_ready && aw_id[SLOT_W-1:0] == SLOT_W'(t)) begin
          aw_out_r[t] <= 1'b1;
        end else if (i_b_valid && i_b_slot == SLOT_W'(t)) begin
          aw_out_r[t] <= 1'b0;
        end
      end
      if (wb_chosen) begin
        wr_pend_r   <= 1'b1;
        wr_issued_r <= 1'b0;
      end else if (b_chosen) begin
        wr_pend_r <= 1'b0;
      end else if (aw_chosen) begin
        wr_issued_r <= 1'b1;
      end
      if (rd_chosen) begin
        rd_live_r   <= 1'b1;
        rd_behind_r <= (wr_pend_r && !b_chosen) || wb_chosen;
      end else if (ar_chosen) begin
        rd_live_r   <= 1'b0;
        rd_behind_r <= 1'b0;
      end else if (b_chosen) begin
        rd_behind_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_chosen) wr_slot_r <= table_free_slot;
  end

  // A line's write enters only after the previous write of the line has its B, so its AW is
  // the only one of the line in flight; a read of the line goes to AR only after the B of
  // every write handed off before it
  a_write_after_write :
  assert property (@(posedge i_clk) !i_rst_n || !wb_chosen || !wr_pend_r);
  a_one_aw :
  assert property (@(posedge i_clk) !i_rst_n || !aw_chosen || (wr_pend_r && !wr_issued_r));
  a_read_after_write :
  assert property (@(posedge i_clk) !i_rst_n || !ar_chosen || !rd_behind_r);
  a_alloc :
  assert property (@(posedge i_clk) !i_rst_n || !wb_chosen || table_alloc);

endmodule
