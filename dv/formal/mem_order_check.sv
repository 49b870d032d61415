// Memory port ordering proof harness

// The harness joins the outstanding-write table and the read and write paths as the memory
// port does, with a table of TABLE_DEPTH slots in place of the port's 32. Slices 0 and 1
// offer reads and writes of four lines, whose numbers are the low two bits of the line
// address. The other address bits, the MSHR index, the strobes, the poison flags and the data
// are tied to zero, and slices 2 and 3 offer nothing. Only compares for equality look at an
// address, so four lines stand for any four.
module mem_order_check
  import pt_pkg::*;
#(
  parameter int unsigned TABLE_DEPTH = 4,
  parameter int unsigned SLOT_W      = $clog2(TABLE_DEPTH),
  parameter int unsigned USED        = 2,
  parameter int unsigned LINE_NUM_W  = 2
) (
  input logic                              i_clk,
  input logic                              i_rst_n,
  input logic                              i_mem_ready,
  input logic [  USED-1:0]                 i_rd_valid,
  input logic [  USED-1:0][LINE_NUM_W-1:0] i_rd_line,
  input logic [  USED-1:0]                 i_wb_valid,
  input logic [  USED-1:0][LINE_NUM_W-1:0] i_wb_line,
  input logic                              i_ar_ready,
  input logic                              i_aw_ready,
  input logic                              i_w_ready,
  input logic                              i_b_valid,
  input logic [SLOT_W-1:0]                 i_b_slot
);

  typedef logic [LINE_NUM_W-1:0] line_num_t;

  logic       [ MAX_SLICES-1:0] rd_valid;
  mem_rd_t    [ MAX_SLICES-1:0] rd;
  logic       [ MAX_SLICES-1:0] wb_valid;
  wb_entry_t  [ MAX_SLICES-1:0] wb;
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
  logic       [ MAX_SLICES-1:0] wr_hold;

  // Widen the offers of the two slices that are used
  always_comb begin
    rd_valid = '0;
    rd       = '0;
    wb_valid = '0;
    wb       = '0;
    for (int unsigned s = 0; s < USED; s++) begin
      rd_valid[s] = i_rd_valid[s];
      rd[s].addr  = line_addr_t'(i_rd_line[s]);
      wb_valid[s] = i_wb_valid[s];
      wb[s].addr  = line_addr_t'(i_wb_line[s]);
      wb[s].mask  = '1;
    end
  end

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
    assign wb_addr[s] = wb[s].addr;
  end

  pt_mem_rd_path #(
    .TABLE_DEPTH(TABLE_DEPTH),
    .SLOT_W     (SLOT_W)
  ) u_rd (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_mem_ready         (i_mem_ready),
    .i_rd_valid          (rd_valid),
    .o_rd_ready          (rd_ready),
    .i_rd                (rd),
    .i_table_valid       (table_valid),
    .i_table_addr        (table_addr),
    .i_wr_valid          (wb_valid),
    .i_wr_take           (wb_ready),
    .i_wr_addr           (wb_addr),
    .i_table_alloc_slot  (table_free_slot),
    .i_table_release     (i_b_valid),
    .i_table_release_slot(i_b_slot),
    .o_wr_hold           (wr_hold),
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
    .i_wb_valid        (wb_valid),
    .o_wb_ready        (wb_ready),
    .i_wb              (wb),
    .i_rd_hold         (wr_hold),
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

  logic                        started_r = 1'b0;
  line_num_t                   chosen;
  logic                        chosen_slice;
  logic                        rd_chosen;
  logic                        wb_chosen;
  logic                        ar_chosen;
  logic                        aw_chosen;
  logic                        b_chosen;
  logic      [       USED-1:0] wb_wait_r;
  logic      [       USED-1:0] wb_taken_r;
  line_num_t [       USED-1:0] wb_line_r;
  logic      [       USED-1:0] rd_wait_r;
  line_num_t [       USED-1:0] rd_line_r;
  logic      [TABLE_DEPTH-1:0] aw_out_r;
  logic                        wr_pend_r;
  logic                        wr_issued_r;
  logic      [     SLOT_W-1:0] wr_slot_r;
  logic      [            2:0] rd_count_r;
  logic                        wr_beside_rd_r;
  logic                        parked_chosen;
  logic                        wr_beside_park_r;

  // Hold a line and its slice, chosen freely at the start
  always_ff @(posedge i_clk) begin
    chosen       <= chosen;
    chosen_slice <= chosen_slice;
  end

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Handshakes on the chosen line
  assign rd_chosen = i_rd_valid[chosen_slice] && rd_ready[chosen_slice] &&
      i_rd_line[chosen_slice] == chosen;
  assign wb_chosen = i_wb_valid[chosen_slice] && wb_ready[chosen_slice] &&
      i_wb_line[chosen_slice] == chosen;
  assign ar_chosen = ar_valid && i_ar_ready && ar_addr == line_addr_t'(chosen);
  assign aw_chosen = aw_valid && i_aw_ready && aw_addr == line_addr_t'(chosen);
  assign b_chosen = i_b_valid && wr_pend_r && i_b_slot == wr_slot_r;

  // Watch the chosen slice's parking slot
  assign parked_chosen = u_rd.park_valid_r[chosen_slice] &&
      u_rd.park_r[chosen_slice].addr == line_addr_t'(chosen);

  // Environment: reset first. Slices hold an offer until it is taken, show a write-back's
  // line a cycle before offering it and pause for a cycle after a hand-off. A line lives in
  // one slice, which may send several reads of it, and writes of it in any order with them.
  // B answers only an issued write.
  always_ff @(posedge i_clk) begin
    wb_wait_r  <= i_wb_valid & ~wb_ready[USED-1:0];
    wb_taken_r <= i_wb_valid & wb_ready[USED-1:0];
    wb_line_r  <= i_wb_line;
    rd_wait_r  <= i_rd_valid & ~rd_ready[USED-1:0];
    rd_line_r  <= i_rd_line;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      for (int unsigned s = 0; s < USED; s++) begin
        assume (!wb_wait_r[s] || i_wb_valid[s]);
        assume (!i_wb_valid[s] || i_wb_line[s] == wb_line_r[s]);
        assume (!wb_taken_r[s] || !i_wb_valid[s]);
        assume (!rd_wait_r[s] || (i_rd_valid[s] && i_rd_line[s] == rd_line_r[s]));
      end
    end
    for (int unsigned s = 0; s < USED; s++) begin
      assume (s == 32'(chosen_slice) || !i_rd_valid[s] || i_rd_line[s] != chosen);
      assume (s == 32'(chosen_slice) || !i_wb_valid[s] || i_wb_line[s] != chosen);
    end
    assume (!i_b_valid || aw_out_r[i_b_slot]);
  end

  // Follow issued writes, the chosen line's write from hand-off to B, and the count of its
  // reads between hand-off and AR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_out_r         <= '0;
      wr_pend_r        <= 1'b0;
      wr_issued_r      <= 1'b0;
      rd_count_r       <= '0;
      wr_beside_rd_r   <= 1'b0;
      wr_beside_park_r <= 1'b0;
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
      rd_count_r <= rd_count_r + 3'(rd_chosen) - 3'(ar_chosen);
      if (wb_chosen && rd_count_r != '0) begin
        wr_beside_rd_r <= 1'b1;
      end
      if (wb_chosen && parked_chosen) begin
        wr_beside_park_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_chosen) wr_slot_r <= table_free_slot;
  end

  // A line's write enters only after the previous write of the line has its B, so its AW is
  // the only one of the line in flight. A read of the line goes to AR only while no write of
  // the line is between hand-off and B, including a write handed off after the read.
  a_write_after_write :
  assert property (@(posedge i_clk) !i_rst_n || !wb_chosen || !wr_pend_r);
  a_one_aw :
  assert property (@(posedge i_clk) !i_rst_n || !aw_chosen || (wr_pend_r && !wr_issued_r));
  a_read_after_write :
  assert property (@(posedge i_clk) !i_rst_n || !ar_chosen || !wr_pend_r);
  a_alloc :
  assert property (@(posedge i_clk) !i_rst_n || !wb_chosen || table_alloc);

  // Reach a write of the line that enters beside a waiting read of it, also a parked one,
  // and a later AR of the line
  c_wr_beside_rd :
  cover property (@(posedge i_clk) i_rst_n && wb_chosen && rd_count_r != '0);
  c_rd_after_wr_beside :
  cover property (@(posedge i_clk) i_rst_n && wr_beside_rd_r && ar_chosen);
  c_wr_beside_park :
  cover property (@(posedge i_clk) i_rst_n && wb_chosen && parked_chosen);
  c_rd_after_wr_beside_park :
  cover property (@(posedge i_clk) i_rst_n && wr_beside_park_r && ar_chosen);

endmodule
