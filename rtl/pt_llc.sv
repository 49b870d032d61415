// Poteau-LLC top level

module pt_llc
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // AXI4 subordinate ports: 0 cluster, 1 to 3 radio DMAs, 4 packet engine
  input  logic [NUM_PORTS-1:0]                 i_s_awvalid,
  output logic [NUM_PORTS-1:0]                 o_s_awready,
  input  logic [NUM_PORTS-1:0][    S_ID_W-1:0] i_s_awid,
  input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] i_s_awaddr,
  input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] i_s_awlen,
  input  logic [NUM_PORTS-1:0][           2:0] i_s_awsize,
  input  logic [NUM_PORTS-1:0][           1:0] i_s_awburst,
  input  logic [NUM_PORTS-1:0][S_AWUSER_W-1:0] i_s_awuser,
  input  logic [NUM_PORTS-1:0]                 i_s_wvalid,
  output logic [NUM_PORTS-1:0]                 o_s_wready,
  input  logic [NUM_PORTS-1:0][  S_DATA_W-1:0] i_s_wdata,
  input  logic [NUM_PORTS-1:0][  S_STRB_W-1:0] i_s_wstrb,
  input  logic [NUM_PORTS-1:0]                 i_s_wlast,
  output logic [NUM_PORTS-1:0]                 o_s_bvalid,
  input  logic [NUM_PORTS-1:0]                 i_s_bready,
  output logic [NUM_PORTS-1:0][    S_ID_W-1:0] o_s_bid,
  output logic [NUM_PORTS-1:0][           1:0] o_s_bresp,
  input  logic [NUM_PORTS-1:0]                 i_s_arvalid,
  output logic [NUM_PORTS-1:0]                 o_s_arready,
  input  logic [NUM_PORTS-1:0][    S_ID_W-1:0] i_s_arid,
  input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] i_s_araddr,
  input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] i_s_arlen,
  input  logic [NUM_PORTS-1:0][           2:0] i_s_arsize,
  input  logic [NUM_PORTS-1:0][           1:0] i_s_arburst,
  input  logic [NUM_PORTS-1:0][S_ARUSER_W-1:0] i_s_aruser,
  output logic [NUM_PORTS-1:0]                 o_s_rvalid,
  input  logic [NUM_PORTS-1:0]                 i_s_rready,
  output logic [NUM_PORTS-1:0][    S_ID_W-1:0] o_s_rid,
  output logic [NUM_PORTS-1:0][  S_DATA_W-1:0] o_s_rdata,
  output logic [NUM_PORTS-1:0][           1:0] o_s_rresp,
  output logic [NUM_PORTS-1:0]                 o_s_rlast,

  // AXI4 manager port to the DDR controller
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

  // APB4 registers
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [  APB_ADDR_W-1:0] i_paddr,
  input  logic [  APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_pstrb,
  input  logic [             2:0] i_pprot,
  output logic                    o_pready,
  output logic [  APB_DATA_W-1:0] o_prdata,
  output logic                    o_pslverr,

  // Interrupts and memory-ready
  output logic o_irq_err,
  output logic o_irq_maint,
  input  logic i_mem_ready
);

  // Block reset: a first stage feeds the slices, which add their own second stage, and a
  // second stage here feeds every unit of the channel, so the whole block enters and leaves
  // reset on one edge
  logic rst_slice_n;
  logic rst_n;
  logic unit_en;

  pt_rst_stage u_rst_slice (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_rst_n(rst_slice_n)
  );

  pt_rst_stage u_rst_channel (
    .i_clk  (i_clk),
    .i_rst_n(rst_slice_n),
    .o_rst_n(rst_n)
  );

  // Enable the units' handshakes from the two stages only, and gate every handshake pin with
  // i_rst_n as its last gate. A transfer that a unit takes in the first cycle of a reset, with
  // the pins already low, is cleared by the reset two edges later and leaves nothing behind.
  assign unit_en = rst_slice_n && rst_n;

  // Memory-ready synchronizer
  logic mem_ready;

  pt_sync #(
    .RESET_VALUE(1'b0)
  ) u_mem_ready_sync (
    .i_clk  (i_clk),
    .i_rst_n(rst_n),
    .i_d    (i_mem_ready),
    .o_q    (mem_ready)
  );

  // Configuration and block status
  cfg_t                                                cfg;
  cfg_t                                                slice_cfg;
  logic                                                accept_en;
  logic                                                channel_idle;
  logic                                                block_idle;
  logic                                                block_empty;
  logic                                                mem_idle;
  logic                                                req_idle;
  logic                                                resp_idle;
  logic                                                mem_err_valid;
  err_rep_t                                            mem_err;
  logic          [MEM_WR_SLOTS-1:0]                    mem_wr_busy;
  logic          [MEM_WR_SLOTS-1:0]                    mem_wr_free;

  // Handshake signals on the inner side of the reset gate
  logic          [   NUM_PORTS-1:0]                    s_awready;
  logic          [   NUM_PORTS-1:0]                    s_wready;
  logic          [   NUM_PORTS-1:0]                    s_bvalid;
  logic          [   NUM_PORTS-1:0]                    s_arready;
  logic          [   NUM_PORTS-1:0]                    s_rvalid;
  logic                                                m_awready;
  logic                                                m_wready;
  logic                                                m_bvalid;
  logic                                                m_arready;
  logic                                                m_rvalid;
  logic                                                m_awvalid;
  logic                                                m_wvalid;
  logic                                                m_bready;
  logic                                                m_arvalid;
  logic                                                m_rready;
  logic                                                pready;
  logic                                                pslverr;

  // Ingress to request crossbar
  logic          [   NUM_PORTS-1:0]                    ing_req_valid;
  logic          [   NUM_PORTS-1:0]                    ing_req_ready;
  line_req_t     [   NUM_PORTS-1:0]                    ing_req;
  slice_t        [   NUM_PORTS-1:0]                    ing_req_slice;
  logic          [   NUM_PORTS-1:0]                    ing_idle;

  // Response crossbar to ingress
  logic          [   NUM_PORTS-1:0]                    ing_rd_valid;
  rd_resp_t      [   NUM_PORTS-1:0]                    ing_rd;
  logic          [   NUM_PORTS-1:0]                    ing_wack_valid;
  wr_ack_t       [   NUM_PORTS-1:0]                    ing_wack;

  // Slice wires: requests, read halves and write acks
  logic          [  MAX_SLICES-1:0]                    slc_req_valid;
  line_req_t     [  MAX_SLICES-1:0]                    slc_req;
  logic          [  MAX_SLICES-1:0]                    slc_req_credit;
  logic          [  MAX_SLICES-1:0]                    slc_rd_valid;
  rd_resp_t      [  MAX_SLICES-1:0]                    slc_rd;
  logic          [  MAX_SLICES-1:0]                    slc_rd_credit;
  logic          [  MAX_SLICES-1:0]                    slc_wack_valid;
  wr_ack_t       [  MAX_SLICES-1:0]                    slc_wack;
  logic          [  MAX_SLICES-1:0]                    slc_wack_credit;

  // Slice wires: memory reads, fills and write-backs
  logic          [  MAX_SLICES-1:0]                    slc_mrd_valid;
  mem_rd_t       [  MAX_SLICES-1:0]                    slc_mrd;
  logic          [  MAX_SLICES-1:0]                    slc_mrd_credit;
  logic          [  MAX_SLICES-1:0]                    slc_fill_valid;
  mem_fill_t     [  MAX_SLICES-1:0]                    slc_fill;
  logic          [  MAX_SLICES-1:0]                    slc_wb_valid;
  wb_entry_t     [  MAX_SLICES-1:0]                    slc_wb;
  logic          [  MAX_SLICES-1:0]                    slc_wb_credit;

  // Slice wires: memory-ready, walks and status, with the capture flops of the status
  logic                                                slc_mem_ready_r;
  logic          [  MAX_SLICES-1:0]                    walk_start;
  walk_cmd_t                                           walk_cmd;
  logic          [  MAX_SLICES-1:0]                    slc_walk_busy;
  logic          [  MAX_SLICES-1:0]                    slc_walk_done;
  logic          [  MAX_SLICES-1:0]                    slc_init_done;
  logic          [  MAX_SLICES-1:0]                    slc_idle;
  logic          [  MAX_SLICES-1:0]                    slc_empty;
  logic          [  MAX_SLICES-1:0]                    walk_busy_r;
  logic          [  MAX_SLICES-1:0]                    walk_done_r;
  logic          [  MAX_SLICES-1:0]                    init_done_r;
  logic          [  MAX_SLICES-1:0]                    idle_r;
  logic          [  MAX_SLICES-1:0]                    empty_r;

  // Maintenance and CAR
  maint_req_t                                          maint_req;
  maint_status_t                                       maint_status;

  // Errors, injection and counter events
  logic          [  MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] slc_err_valid;
  err_rep_t      [  MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] slc_err;
  logic          [  MAX_SLICES-1:0][  CORRECTED_W-1:0] slc_corrected;
  inj_t          [  MAX_SLICES-1:0]                    slc_inj;
  logic          [  MAX_SLICES-1:0]                    slc_inj_done;
  logic          [  MAX_SLICES-1:0]                    inj_done_r;
  slice_evt_t    [  MAX_SLICES-1:0]                    slc_evt;

  // Ingress ports, which hold their handshakes low while either reset stage is low
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    pt_ingress #(
      .PORT_ID(p)
    ) u_ingress (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_mem_ready (mem_ready),
      .i_accept_en (accept_en),
      .i_port_en   (unit_en),
      .i_awvalid   (i_s_awvalid[p]),
      .o_awready   (s_awready[p]),
      .i_awid      (i_s_awid[p]),
      .i_awaddr    (i_s_awaddr[p]),
      .i_awlen     (i_s_awlen[p]),
      .i_awsize    (i_s_awsize[p]),
      .i_awburst   (i_s_awburst[p]),
      .i_awuser    (i_s_awuser[p]),
      .i_wvalid    (i_s_wvalid[p]),
      .o_wready    (s_wready[p]),
      .i_wdata     (i_s_wdata[p]),
      .i_wstrb     (i_s_wstrb[p]),
      .i_wlast     (i_s_wlast[p]),
      .o_bvalid    (s_bvalid[p]),
      .i_bready    (i_s_bready[p]),
      .o_bid       (o_s_bid[p]),
      .o_bresp     (o_s_bresp[p]),
      .i_arvalid   (i_s_arvalid[p]),
      .o_arready   (s_arready[p]),
      .i_arid      (i_s_arid[p]),
      .i_araddr    (i_s_araddr[p]),
      .i_arlen     (i_s_arlen[p]),
      .i_arsize    (i_s_arsize[p]),
      .i_arburst   (i_s_arburst[p]),
      .i_aruser    (i_s_aruser[p]),
      .o_rvalid    (s_rvalid[p]),
      .i_rready    (i_s_rready[p]),
      .o_rid       (o_s_rid[p]),
      .o_rdata     (o_s_rdata[p]),
      .o_rresp     (o_s_rresp[p]),
      .o_rlast     (o_s_rlast[p]),
      .o_req_valid (ing_req_valid[p]),
      .i_req_ready (ing_req_ready[p]),
      .o_req       (ing_req[p]),
      .o_req_slice (ing_req_slice[p]),
      .i_rd_valid  (ing_rd_valid[p]),
      .i_rd        (ing_rd[p]),
      .i_wack_valid(ing_wack_valid[p]),
      .i_wack      (ing_wack[p]),
      .o_idle      (ing_idle[p])
    );
  end

  // Gate the port pins last with the reset input
  assign o_s_awready = s_awready & {NUM_PORTS{i_rst_n}};
  assign o_s_wready  = s_wready & {NUM_PORTS{i_rst_n}};
  assign o_s_bvalid  = s_bvalid & {NUM_PORTS{i_rst_n}};
  assign o_s_arready = s_arready & {NUM_PORTS{i_rst_n}};
  assign o_s_rvalid  = s_rvalid & {NUM_PORTS{i_rst_n}};

  // Crossbars
  pt_req_xbar u_req_xbar (
    .i_clk   (i_clk),
    .i_rst_n (rst_n),
    .i_valid (ing_req_valid),
    .o_ready (ing_req_ready),
    .i_req   (ing_req),
    .i_slice (ing_req_slice),
    .o_valid (slc_req_valid),
    .o_req   (slc_req),
    .i_credit(slc_req_credit),
    .o_idle  (req_idle)
  );

  pt_resp_xbar u_resp_xbar (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_rd_valid   (slc_rd_valid),
    .i_rd         (slc_rd),
    .o_rd_credit  (slc_rd_credit),
    .i_wack_valid (slc_wack_valid),
    .i_wack       (slc_wack),
    .o_wack_credit(slc_wack_credit),
    .o_rd_valid   (ing_rd_valid),
    .o_rd         (ing_rd),
    .o_wack_valid (ing_wack_valid),
    .o_wack       (ing_wack),
    .o_idle       (resp_idle)
  );

  // Memory-ready for the slices, from a flop of their own
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slc_mem_ready_r <= 1'b0;
    end else begin
      slc_mem_ready_r <= mem_ready;
    end
  end

  // Slices, each with its number tied off here
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice
    pt_slice u_slice (
      .i_clk        (i_clk),
      .i_rst_n      (rst_slice_n),
      .i_slice_id   (slice_t'(s)),
      .i_cfg        (slice_cfg),
      .i_mem_ready  (slc_mem_ready_r),
      .i_req_valid  (slc_req_valid[s]),
      .i_req        (slc_req[s]),
      .o_req_credit (slc_req_credit[s]),
      .o_rd_valid   (slc_rd_valid[s]),
      .o_rd         (slc_rd[s]),
      .i_rd_credit  (slc_rd_credit[s]),
      .o_wack_valid (slc_wack_valid[s]),
      .o_wack       (slc_wack[s]),
      .i_wack_credit(slc_wack_credit[s]),
      .o_mrd_valid  (slc_mrd_valid[s]),
      .o_mrd        (slc_mrd[s]),
      .i_mrd_credit (slc_mrd_credit[s]),
      .i_fill_valid (slc_fill_valid[s]),
      .i_fill       (slc_fill[s]),
      .o_wb_valid   (slc_wb_valid[s]),
      .o_wb         (slc_wb[s]),
      .i_wb_credit  (slc_wb_credit[s]),
      .i_walk_start (walk_start[s]),
      .i_walk_cmd   (walk_cmd),
      .o_walk_busy  (slc_walk_busy[s]),
      .o_walk_done  (slc_walk_done[s]),
      .i_inj        (slc_inj[s]),
      .o_inj_done   (slc_inj_done[s]),
      .o_err_valid  (slc_err_valid[s]),
      .o_err        (slc_err[s]),
      .o_corrected  (slc_corrected[s]),
      .o_evt        (slc_evt[s]),
      .o_init_done  (slc_init_done[s]),
      .o_idle       (slc_idle[s]),
      .o_empty      (slc_empty[s])
    );
  end

  // Capture the slices' status and walk wires. Error reports, corrected counts and counter
  // events are captured by the error log and the counters themselves.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      walk_busy_r <= '0;
      walk_done_r <= '0;
      init_done_r <= '0;
      idle_r      <= '0;
      empty_r     <= '0;
      inj_done_r  <= '0;
    end else begin
      walk_busy_r <= slc_walk_busy;
      walk_done_r <= slc_walk_done;
      init_done_r <= slc_init_done;
      idle_r      <= slc_idle;
      empty_r     <= slc_empty;
      inj_done_r  <= slc_inj_done;
    end
  end

  // Maintenance and CAR controller
  pt_maint_ctrl u_maint_ctrl (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_mem_ready  (mem_ready),
    .i_slices_log2(cfg.slices_log2),
    .i_req        (maint_req),
    .o_status     (maint_status),
    .o_walk_start (walk_start),
    .o_walk_cmd   (walk_cmd),
    .i_walk_busy  (walk_busy_r),
    .i_walk_done  (walk_done_r),
    .i_wr_busy    (mem_wr_busy),
    .i_wr_free    (mem_wr_free)
  );

  // Memory port
  assign m_awready = i_m_awready && unit_en;
  assign m_wready  = i_m_wready && unit_en;
  assign m_bvalid  = i_m_bvalid && unit_en;
  assign m_arready = i_m_arready && unit_en;
  assign m_rvalid  = i_m_rvalid && unit_en;

  pt_mem_port u_mem_port (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_mem_ready (mem_ready),
    .i_rd_valid  (slc_mrd_valid),
    .i_rd        (slc_mrd),
    .o_rd_credit (slc_mrd_credit),
    .o_fill_valid(slc_fill_valid),
    .o_fill      (slc_fill),
    .i_wb_valid  (slc_wb_valid),
    .i_wb        (slc_wb),
    .o_wb_credit (slc_wb_credit),
    .o_m_awvalid (m_awvalid),
    .i_m_awready (m_awready),
    .o_m_awid    (o_m_awid),
    .o_m_awaddr  (o_m_awaddr),
    .o_m_awlen   (o_m_awlen),
    .o_m_awsize  (o_m_awsize),
    .o_m_awburst (o_m_awburst),
    .o_m_awuser  (o_m_awuser),
    .o_m_wvalid  (m_wvalid),
    .i_m_wready  (m_wready),
    .o_m_wdata   (o_m_wdata),
    .o_m_wstrb   (o_m_wstrb),
    .o_m_wlast   (o_m_wlast),
    .i_m_bvalid  (m_bvalid),
    .o_m_bready  (m_bready),
    .i_m_bid     (i_m_bid),
    .i_m_bresp   (i_m_bresp),
    .o_m_arvalid (m_arvalid),
    .i_m_arready (m_arready),
    .o_m_arid    (o_m_arid),
    .o_m_araddr  (o_m_araddr),
    .o_m_arlen   (o_m_arlen),
    .o_m_arsize  (o_m_arsize),
    .o_m_arburst (o_m_arburst),
    .i_m_rvalid  (m_rvalid),
    .o_m_rready  (m_rready),
    .i_m_rid     (i_m_rid),
    .i_m_rdata   (i_m_rdata),
    .i_m_rresp   (i_m_rresp),
    .i_m_rlast   (i_m_rlast),
    .o_err_valid (mem_err_valid),
    .o_err       (mem_err),
    .o_wr_busy   (mem_wr_busy),
    .o_wr_free   (mem_wr_free),
    .o_idle      (mem_idle)
  );

  assign o_m_awvalid  = m_awvalid && unit_en && i_rst_n;
  assign o_m_wvalid   = m_wvalid && unit_en && i_rst_n;
  assign o_m_bready   = m_bready && unit_en && i_rst_n;
  assign o_m_arvalid  = m_arvalid && unit_en && i_rst_n;
  assign o_m_rready   = m_rready && unit_en && i_rst_n;

  // Block status. Idle and empty also need every channel buffer empty and every credit home,
  // because a request or write-back in the channel is in no slice's count.
  assign accept_en    = &init_done_r;
  assign channel_idle = (&ing_idle) && req_idle && resp_idle && mem_idle;
  assign block_idle   = channel_idle && (&idle_r);
  assign block_empty  = channel_idle && (&empty_r);

  // Register file
  pt_regs u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .i_out_en         (unit_en),
    .o_pready         (pready),
    .o_prdata         (o_prdata),
    .o_pslverr        (pslverr),
    .o_cfg            (cfg),
    .o_slice_cfg      (slice_cfg),
    .i_init_done      (accept_en),
    .i_mem_ready      (mem_ready),
    .i_idle           (block_idle),
    .i_empty          (block_empty),
    .i_slice_err_valid(slc_err_valid),
    .i_slice_err      (slc_err),
    .i_corrected      (slc_corrected),
    .i_mem_err_valid  (mem_err_valid),
    .i_mem_err        (mem_err),
    .i_evt            (slc_evt),
    .o_inj            (slc_inj),
    .i_inj_done       (inj_done_r),
    .o_maint_req      (maint_req),
    .i_maint_status   (maint_status),
    .o_irq_err        (o_irq_err),
    .o_irq_maint      (o_irq_maint)
  );

  assign o_pready  = pready && i_rst_n;
  assign o_pslverr = pslverr && i_rst_n;

`ifndef SYNTHESIS
  // Track whether memory has been ready since reset. The memory port gates its valids with the
  // synchronized memory-ready of the same cycle, so the check takes that cycle in as well.
  logic mem_ready_seen_r;
  logic mem_ready_seen;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mem_ready_seen_r <= 1'b0;
    end else if (mem_ready) begin
      mem_ready_seen_r <= 1'b1;
    end
  end

  assign mem_ready_seen = mem_ready_seen_r || mem_ready;

  // Initialization: no AXI port accepts before every slice is ready
  a_accept_en_stays :
  assert property (@(posedge i_clk) disable iff (!rst_n) accept_en |=> accept_en);

  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !accept_en |-> !(|{o_s_awready, o_s_wready, o_s_arready}));

  // Reset: every handshake pin stays low while i_rst_n or either stage is low
  logic pin_en;

  assign pin_en = i_rst_n && rst_slice_n && rst_n;

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !pin_en |-> !(|{
      o_s_awready, o_s_wready, o_s_arready, o_s_bvalid, o_s_rvalid, o_pready,
      o_m_arvalid, o_m_awvalid, o_m_wvalid, o_m_rready, o_m_bready
  }));

  // Every handshake at a pin is also one at the unit behind it
  logic [NUM_PORTS-1:0] pin_aw_take;
  logic [NUM_PORTS-1:0] pin_w_take;
  logic [NUM_PORTS-1:0] pin_b_take;
  logic [NUM_PORTS-1:0] pin_ar_take;
  logic [NUM_PORTS-1:0] pin_r_take;
  logic [NUM_PORTS-1:0] unit_aw_take;
  logic [NUM_PORTS-1:0] unit_w_take;
  logic [NUM_PORTS-1:0] unit_b_take;
  logic [NUM_PORTS-1:0] unit_ar_take;
  logic [NUM_PORTS-1:0] unit_r_take;

  assign pin_aw_take = i_s_awvalid & o_s_awready;
  assign pin_w_take  = i_s_wvalid & o_s_wready;
  assign pin_b_take  = o_s_bvalid & i_s_bready;
  assign pin_ar_take = i_s_arvalid & o_s_arready;
  assign pin_r_take  = o_s_rvalid & i_s_rready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unit_take
    assign unit_aw_take[p] = g_port[p].u_ingress.awvalid && g_port[p].u_ingress.awready;
    assign unit_w_take[p]  = g_port[p].u_ingress.wvalid && g_port[p].u_ingress.wready;
    assign unit_b_take[p]  = g_port[p].u_ingress.bvalid && g_port[p].u_ingress.bready;
    assign unit_ar_take[p] = g_port[p].u_ingress.arvalid && g_port[p].u_ingress.arready;
    assign unit_r_take[p]  = g_port[p].u_ingress.rvalid && g_port[p].u_ingress.rready;
  end

  a_port_take_inside :
  assert property (@(posedge i_clk) (
      (pin_aw_take & ~unit_aw_take) | (pin_w_take & ~unit_w_take) | (pin_b_take & ~unit_b_take) |
      (pin_ar_take & ~unit_ar_take) | (pin_r_take & ~unit_r_take)
  ) == '0);

  a_manager_take_inside :
  assert property (@(posedge i_clk)
      (!(o_m_awvalid && i_m_awready) || (m_awvalid && m_awready)) &&
      (!(o_m_wvalid && i_m_wready) || (m_wvalid && m_wready)) &&
      (!(i_m_bvalid && o_m_bready) || (m_bvalid && m_bready)) &&
      (!(o_m_arvalid && i_m_arready) || (m_arvalid && m_arready)) &&
      (!(i_m_rvalid && o_m_rready) || (m_rvalid && m_rready)));

  a_apb_take_inside :
  assert property (@(posedge i_clk) i_psel && i_penable && o_pready |-> u_regs.access);

  // The peer holds an offered transfer until it is taken; its own reset ends an offer
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_peer_check
    a_ar_stable :
    assert property (@(posedge i_clk) disable iff (!pin_en)
        i_s_arvalid[p] && !o_s_arready[p] |=> i_s_arvalid[p] && $stable(
        {i_s_arid[p], i_s_araddr[p], i_s_arlen[p], i_s_arsize[p], i_s_arburst[p], i_s_aruser[p]}
    ));

    a_aw_stable :
    assert property (@(posedge i_clk) disable iff (!pin_en)
        i_s_awvalid[p] && !o_s_awready[p] |=> i_s_awvalid[p] && $stable(
        {i_s_awid[p], i_s_awaddr[p], i_s_awlen[p], i_s_awsize[p], i_s_awburst[p], i_s_awuser[p]}
    ));

    a_w_stable :
    assert property (@(posedge i_clk) disable iff (!pin_en)
        i_s_wvalid[p] && !o_s_wready[p] |=> i_s_wvalid[p] && $stable(
        {i_s_wdata[p], i_s_wstrb[p], i_s_wlast[p]}
    ));
  end

  // No valid, credit or arming on a slice wire from the channel side during reset
  logic [MAX_SLICES-1:0] inj_arm;

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_inj_arm
    assign inj_arm[s] = slc_inj[s].arm;
  end

  a_no_slice_wire_in_reset :
  assert property (@(posedge i_clk) !rst_n |=> !(|{
      slc_req_valid, slc_fill_valid, walk_start, slc_rd_credit, slc_wack_credit,
      slc_mrd_credit, slc_wb_credit, inj_arm
  }));

  // Memory-ready: no manager request before memory is first ready
  a_no_mem_traffic_before_ready :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !mem_ready_seen |-> !(o_m_arvalid || o_m_awvalid || o_m_wvalid));

  // No request credit is created or lost: once every slice has been idle and no request has
  // left for CREDIT_LOOP cycles, every credit is back in the request crossbar
  logic [$clog2(CREDIT_LOOP+1)-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || !(&idle_r) || (|slc_req_valid)) begin
      quiet_r <= '0;
    end else if (quiet_r != ($clog2(CREDIT_LOOP + 1))'(CREDIT_LOOP)) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  a_request_credits_home :
  assert property (@(posedge i_clk) disable iff (!rst_n) quiet_r == ($clog2(
      CREDIT_LOOP + 1
  ))'(CREDIT_LOOP) && !(|slc_req_valid) |-> req_idle);
`endif

endmodule
