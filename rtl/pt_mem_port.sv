// Memory port

module pt_mem_port
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,

  // Slice wires: the slices' drive flops in, credit and fill flops out
  input  logic      [MAX_SLICES-1:0] i_rd_valid,
  input  mem_rd_t   [MAX_SLICES-1:0] i_rd,
  output logic      [MAX_SLICES-1:0] o_rd_credit,
  output logic      [MAX_SLICES-1:0] o_fill_valid,
  output mem_fill_t [MAX_SLICES-1:0] o_fill,
  input  logic      [MAX_SLICES-1:0] i_wb_valid,
  input  wb_entry_t [MAX_SLICES-1:0] i_wb,
  output logic      [MAX_SLICES-1:0] o_wb_credit,

  // AXI4 manager
  output logic                 o_m_awvalid,
  input  logic                 i_m_awready,
  output logic [   M_ID_W-1:0] o_m_awid,
  output logic [   ADDR_W-1:0] o_m_awaddr,
  output logic [AXI_LEN_W-1:0] o_m_awlen,
  output logic [          2:0] o_m_awsize,
  output logic [          1:0] o_m_awburst,
  output logic                 o_m_awuser,
  output logic                 o_m_wvalid,
  input  logic                 i_m_wready,
  output logic [ M_DATA_W-1:0] o_m_wdata,
  output logic [ M_STRB_W-1:0] o_m_wstrb,
  output logic                 o_m_wlast,
  input  logic                 i_m_bvalid,
  output logic                 o_m_bready,
  input  logic [   M_ID_W-1:0] i_m_bid,
  input  logic [          1:0] i_m_bresp,
  output logic                 o_m_arvalid,
  input  logic                 i_m_arready,
  output logic [   M_ID_W-1:0] o_m_arid,
  output logic [   ADDR_W-1:0] o_m_araddr,
  output logic [AXI_LEN_W-1:0] o_m_arlen,
  output logic [          2:0] o_m_arsize,
  output logic [          1:0] o_m_arburst,
  input  logic                 i_m_rvalid,
  output logic                 o_m_rready,
  input  logic [   M_ID_W-1:0] i_m_rid,
  input  logic [ M_DATA_W-1:0] i_m_rdata,
  input  logic [          1:0] i_m_rresp,
  input  logic                 i_m_rlast,

  output logic                        o_err_valid,
  output err_rep_t                    o_err,
  output logic     [MEM_WR_SLOTS-1:0] o_wr_busy,
  output logic     [MEM_WR_SLOTS-1:0] o_wr_free,
  output logic                        o_idle
);

  // Write IDs are {slice, table slot}. The slot alone finds the write at B,
  // and the slice only helps in traces. Read IDs are {slice, MSHR}.
  localparam int unsigned TABLE_SLOT_W = M_ID_W - SLICE_W;
  localparam int unsigned TABLE_DEPTH = 1 << TABLE_SLOT_W;
  localparam int unsigned RD_COUNT_W = $clog2(M_RD_OUT) + 1;

  // Two beats of 32 bytes per line
  localparam logic [AXI_LEN_W-1:0] LINE_BURST_LEN = AXI_LEN_W'(1);
  localparam logic [2:0] LINE_BURST_SIZE = 3'd5;

  logic       [ TABLE_DEPTH-1:0] table_valid;
  line_addr_t [ TABLE_DEPTH-1:0] table_addr;
  logic                          table_empty;
  logic                          table_free_avail;
  logic       [TABLE_SLOT_W-1:0] table_free_slot;
  logic                          table_alloc;
  line_addr_t                    table_alloc_addr;
  logic                          table_release;

  line_addr_t                    ar_addr;
  line_addr_t                    aw_addr;
  logic                          rd_idle;
  logic                          wr_idle;

  logic                          ar_fire;
  logic                          r_fire;
  logic                          r_last_fire;
  logic       [  RD_COUNT_W-1:0] rd_out_r;

  // Read and write-back queues, one of each a slice
  localparam int unsigned RD_W = $bits(mem_rd_t);
  localparam int unsigned WB_W = $bits(wb_entry_t);

  logic       [  MAX_SLICES-1:0]           rdq_valid;
  logic       [  MAX_SLICES-1:0][RD_W-1:0] rdq_bits;
  mem_rd_t    [  MAX_SLICES-1:0]           rdq_head;
  logic       [  MAX_SLICES-1:0]           rdq_ready;
  logic       [  MAX_SLICES-1:0]           rdq_pop;
  logic       [  MAX_SLICES-1:0]           rdq_empty;
  logic       [  MAX_SLICES-1:0]           wbq_valid;
  logic       [  MAX_SLICES-1:0][WB_W-1:0] wbq_bits;
  wb_entry_t  [  MAX_SLICES-1:0]           wbq_head;
  logic       [  MAX_SLICES-1:0]           wbq_settled_r;
  logic       [  MAX_SLICES-1:0]           wbq_offer;
  logic       [  MAX_SLICES-1:0]           wbq_take;
  logic       [  MAX_SLICES-1:0]           wbq_empty;

  logic       [  MAX_SLICES-1:0]           fill_valid_r;
  mem_fill_t  [  MAX_SLICES-1:0]           fill_r;
  logic       [TABLE_SLOT_W-1:0]           b_slot;
  logic                                    bresp_err_r;
  err_rep_t                                bresp_rep_r;
  logic       [ TABLE_DEPTH-1:0]           wr_free_r;
  line_addr_t [  MAX_SLICES-1:0]           wb_addr;
  logic       [  MAX_SLICES-1:0]           wr_hold;

  // Written lines awaiting B
  pt_mem_wr_table #(
    .DEPTH (TABLE_DEPTH),
    .SLOT_W(TABLE_SLOT_W)
  ) u_table (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (table_alloc),
    .i_alloc_addr  (table_alloc_addr),
    .o_free_avail  (table_free_avail),
    .o_free_slot   (table_free_slot),
    .i_release     (table_release),
    .i_release_slot(b_slot),
    .o_valid       (table_valid),
    .o_addr        (table_addr),
    .o_empty       (table_empty)
  );

  // Capture each slice's reads and write-backs straight into queues of their own
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_queue
    pt_credit_fifo #(
      .WIDTH(RD_W),
      .DEPTH(MRD_CREDITS)
    ) u_rdq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_rd_valid[s]),
      .i_data  (i_rd[s]),
      .o_credit(o_rd_credit[s]),
      .o_valid (rdq_valid[s]),
      .o_data  (rdq_bits[s]),
      .i_pop   (rdq_pop[s]),
      .o_empty (rdq_empty[s])
    );

    assign rdq_head[s] = mem_rd_t'(rdq_bits[s]);
    assign rdq_pop[s]  = rdq_valid[s] && rdq_ready[s];

    // A write-back's credit goes back as its line enters the write table, so the slice keeps
    // the line in its own compare until then, and the lines of a slice enter in order
    pt_credit_fifo #(
      .WIDTH(WB_W),
      .DEPTH(WB_CREDITS)
    ) u_wbq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_wb_valid[s]),
      .i_data  (i_wb[s]),
      .o_credit(o_wb_credit[s]),
      .o_valid (wbq_valid[s]),
      .o_data  (wbq_bits[s]),
      .i_pop   (wbq_take[s]),
      .o_empty (wbq_empty[s])
    );

    assign wbq_head[s] = wb_entry_t'(wbq_bits[s]);
    assign wb_addr[s]  = wbq_head[s].addr;
  end

  // Offer a queue head only from its second cycle at the head, because the write path and the
  // read path compare the offered line with a flop a cycle old
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbq_settled_r <= '0;
    end else begin
      wbq_settled_r <= wbq_valid & ~wbq_take;
    end
  end

  assign wbq_offer = wbq_valid & wbq_settled_r;

  // Reads, compared with the table as writes enter it and leave

  pt_mem_rd_path #(
    .TABLE_DEPTH(TABLE_DEPTH),
    .SLOT_W     (TABLE_SLOT_W)
  ) u_rd (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_mem_ready         (i_mem_ready),
    .i_rd_valid          (rdq_valid),
    .o_rd_ready          (rdq_ready),
    .i_rd                (rdq_head),
    .i_table_valid       (table_valid),
    .i_table_addr        (table_addr),
    .i_wr_valid          (wbq_offer),
    .i_wr_take           (wbq_take),
    .i_wr_addr           (wb_addr),
    .i_table_alloc_slot  (table_free_slot),
    .i_table_release     (table_release),
    .i_table_release_slot(b_slot),
    .o_wr_hold           (wr_hold),
    .o_ar_valid          (o_m_arvalid),
    .i_ar_ready          (i_m_arready),
    .o_ar_id             (o_m_arid),
    .o_ar_addr           (ar_addr),
    .o_idle              (rd_idle)
  );

  assign o_m_araddr  = {ar_addr, OFFSET_W'(0)};
  assign o_m_arlen   = LINE_BURST_LEN;
  assign o_m_arsize  = LINE_BURST_SIZE;
  assign o_m_arburst = AXI_BURST_INCR;

  // Writes
  pt_mem_wr_path #(
    .TABLE_DEPTH(TABLE_DEPTH),
    .SLOT_W     (TABLE_SLOT_W)
  ) u_wr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_mem_ready       (i_mem_ready),
    .i_wb_valid        (wbq_offer),
    .o_wb_ready        (wbq_take),
    .i_wb              (wbq_head),
    .i_rd_hold         (wr_hold),
    .i_table_valid     (table_valid),
    .i_table_addr      (table_addr),
    .i_table_free_avail(table_free_avail),
    .i_table_free_slot (table_free_slot),
    .o_table_alloc     (table_alloc),
    .o_table_alloc_addr(table_alloc_addr),
    .o_aw_valid        (o_m_awvalid),
    .i_aw_ready        (i_m_awready),
    .o_aw_id           (o_m_awid),
    .o_aw_addr         (aw_addr),
    .o_aw_poison       (o_m_awuser),
    .o_w_valid         (o_m_wvalid),
    .i_w_ready         (i_m_wready),
    .o_w_data          (o_m_wdata),
    .o_w_strb          (o_m_wstrb),
    .o_w_last          (o_m_wlast),
    .o_idle            (wr_idle)
  );

  assign o_m_awaddr    = {aw_addr, OFFSET_W'(0)};
  assign o_m_awlen     = LINE_BURST_LEN;
  assign o_m_awsize    = LINE_BURST_SIZE;
  assign o_m_awburst   = AXI_BURST_INCR;

  // Take every B and free its table slot
  assign o_m_bready    = 1'b1;
  assign b_slot        = i_m_bid[TABLE_SLOT_W-1:0];
  assign table_release = i_m_bvalid;

  // Report a write that failed, with the line its slot held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bresp_err_r <= 1'b0;
      wr_free_r   <= '0;
    end else begin
      bresp_err_r <= i_m_bvalid && (i_m_bresp != AXI_RESP_OKAY);
      wr_free_r   <= i_m_bvalid ? ({{(TABLE_DEPTH - 1) {1'b0}}, 1'b1} << b_slot) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_bvalid) begin
      bresp_rep_r.kind     <= ERR_MEM_WRITE;
      bresp_rep_r.slice    <= i_m_bid[M_ID_W-1-:SLICE_W];
      bresp_rep_r.set      <= addr_set(table_addr[b_slot]);
      bresp_rep_r.way      <= '0;
      bresp_rep_r.addr     <= table_addr[b_slot];
      bresp_rep_r.syndrome <= SYNDROME_W'(i_m_bresp);
    end
  end

  assign o_err_valid = bresp_err_r;
  assign o_err       = bresp_rep_r;

  // Lines awaiting B, and the slots released a cycle after their B, as the valid bits drop
  assign o_wr_busy   = table_valid;
  assign o_wr_free   = wr_free_r;

  // Forward every R beat to its slice, registered
  assign o_m_rready  = 1'b1;
  assign ar_fire     = o_m_arvalid && i_m_arready;
  assign r_fire      = i_m_rvalid;
  assign r_last_fire = i_m_rvalid && i_m_rlast;

  // Each slice's fill wire has drive flops of its own, loaded only with its own beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= '0;
    end else begin
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        fill_valid_r[s] <= r_fire && (i_m_rid[M_ID_W-1-:SLICE_W] == slice_t'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      if (r_fire && (i_m_rid[M_ID_W-1-:SLICE_W] == slice_t'(s))) begin
        fill_r[s].idx  <= i_m_rid[MSHR_W-1:0];
        fill_r[s].beat <= i_m_rlast;
        fill_r[s].err  <= i_m_rresp != AXI_RESP_OKAY;
        fill_r[s].data <= i_m_rdata;
      end
    end
  end

  assign o_fill_valid = fill_valid_r;
  assign o_fill       = fill_r;

  // Count reads in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
    end else begin
      rd_out_r <= rd_out_r + RD_COUNT_W'(ar_fire) - RD_COUNT_W'(r_last_fire);
    end
  end

  assign o_idle = rd_idle && wr_idle && table_empty && (rd_out_r == '0) && (fill_valid_r == '0) &&
      (&rdq_empty) && (&wbq_empty);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Shadow ID tracking for the checks below
  logic [(1<<M_ID_W)-1:0] rd_busy_r;
  logic [(1<<M_ID_W)-1:0] rd_beat0_r;
  logic [(1<<M_ID_W)-1:0] wr_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= '0;
      rd_beat0_r <= '0;
      wr_busy_r  <= '0;
    end else begin
      if (r_fire) begin
        rd_beat0_r[i_m_rid] <= !i_m_rlast;
        if (i_m_rlast) begin
          rd_busy_r[i_m_rid] <= 1'b0;
        end
      end
      if (ar_fire) begin
        rd_busy_r[o_m_arid] <= 1'b1;
      end
      if (i_m_bvalid) begin
        wr_busy_r[i_m_bid] <= 1'b0;
      end
      if (o_m_awvalid && i_m_awready) begin
        wr_busy_r[o_m_awid] <= 1'b1;
      end
    end
  end


  // Handshake stability
  logic [M_ID_W+ADDR_W+AXI_LEN_W+5-1:0] ar_payload;
  logic [M_ID_W+ADDR_W+AXI_LEN_W+6-1:0] aw_payload;
  logic [          M_DATA_W+M_STRB_W:0] w_payload;
  logic                                 ar_wait;
  logic                                 aw_wait;
  logic                                 w_wait;

  assign ar_payload = {o_m_arid, o_m_araddr, o_m_arlen, o_m_arsize, o_m_arburst};
  assign aw_payload = {o_m_awid, o_m_awaddr, o_m_awlen, o_m_awsize, o_m_awburst, o_m_awuser};
  assign w_payload  = {o_m_wdata, o_m_wstrb, o_m_wlast};
  assign ar_wait    = o_m_arvalid && !i_m_arready;
  assign aw_wait    = o_m_awvalid && !i_m_awready;
  assign w_wait     = o_m_wvalid && !i_m_wready;

  a_ar_stable :
  assert property (ar_wait |=> o_m_arvalid && $stable(ar_payload));

  a_aw_stable :
  assert property (aw_wait |=> o_m_awvalid && $stable(aw_payload));

  a_w_stable :
  assert property (w_wait |=> o_m_wvalid && $stable(w_payload));

  // Nothing new offered while memory is not ready; a transfer already offered stays
  logic w_mid_burst;

  assign w_mid_burst = o_m_wvalid && i_m_wready && !o_m_wlast;

  a_no_new_ar_unready :
  assert property (!i_mem_ready && !$past(ar_wait) |-> !o_m_arvalid);

  a_no_new_aw_unready :
  assert property (!i_mem_ready && !$past(aw_wait) |-> !o_m_awvalid);

  a_no_new_w_unready :
  assert property (!i_mem_ready && !$past(w_wait || w_mid_burst) |-> !o_m_wvalid);

  // IDs in flight are unique
  a_ar_id_unique :
  assert property (ar_fire |-> !rd_busy_r[o_m_arid]);

  a_aw_id_unique :
  assert property (o_m_awvalid && i_m_awready |-> !wr_busy_r[o_m_awid]);

  a_r_id_known :
  assert property (r_fire |-> rd_busy_r[i_m_rid]);

  a_r_beat_order :
  assert property (r_fire |-> rd_beat0_r[i_m_rid] == i_m_rlast);

  a_b_id_known :
  assert property (i_m_bvalid |-> wr_busy_r[i_m_bid] && table_valid[i_m_bid[TABLE_SLOT_W-1:0]]);

  // Bounded outstanding reads and table
  a_rd_out_range :
  assert property (rd_out_r <= RD_COUNT_W'(M_RD_OUT));

  a_table_no_overflow :
  assert property (table_alloc |-> table_free_avail);

  // A released slot drops its busy bit in the cycle it is reported free
  a_wr_free_was_busy :
  assert property ((o_wr_free & ~$past(o_wr_busy)) == '0);

  a_wr_free_clears :
  assert property ((o_wr_free & o_wr_busy) == '0);

  // Never read a line while a write of it is in the table, from its hand-off to its B, and
  // never take a second write of a line
  logic [TABLE_DEPTH-1:0] ar_match;
  logic [TABLE_DEPTH-1:0] alloc_match;

  always_comb begin
    for (int unsigned t = 0; t < TABLE_DEPTH; t++) begin
      ar_match[t]    = table_valid[t] && table_addr[t] == ar_addr;
      alloc_match[t] = table_valid[t] && table_addr[t] == table_alloc_addr;
    end
  end

  a_read_after_write :
  assert property (ar_fire |-> ar_match == '0);

  a_write_after_write :
  assert property (table_alloc |-> alloc_match == '0);

  // A write-back's credit goes back only in the cycle after its line entered the table, and
  // nothing is driven toward a slice in reset
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice_check
    a_wb_credit_after_table :
    assert property (o_wb_credit[s] |-> $past(wbq_take[s] && table_alloc));

    a_wb_offer_settled :
    assert property (wbq_offer[s] |-> $past(wbq_valid[s]) && $stable(wbq_head[s]));
  end

  a_no_fill_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_n |=> o_fill_valid == '0);

  a_no_credit_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0)
      !i_rst_n |=> o_rd_credit == '0 && o_wb_credit == '0);
`endif

endmodule
