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

  // Memory-ready synchronizer
  logic mem_ready;

  pt_sync #(
    .RESET_VALUE(1'b0)
  ) u_mem_ready_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_mem_ready),
    .o_q    (mem_ready)
  );

  // Configuration and block status
  cfg_t                       cfg;
  logic                       accept_en;
  logic                       block_idle;
  logic                       block_empty;
  logic                       mem_idle;
  logic                       mem_err_valid;
  err_rep_t                   mem_err;
  logic      [MEM_WR_SLOTS-1:0] mem_wr_busy;
  logic      [MEM_WR_SLOTS-1:0] mem_wr_free;

  // Ingress to request crossbar
  logic      [ NUM_PORTS-1:0] ing_req_valid;
  logic      [ NUM_PORTS-1:0] ing_req_ready;
  line_req_t [ NUM_PORTS-1:0] ing_req;
  slice_t    [ NUM_PORTS-1:0] ing_req_slice;
  logic      [ NUM_PORTS-1:0] ing_idle;

  // Response crossbar to ingress
  logic      [ NUM_PORTS-1:0] ing_rd_valid;
  rd_resp_t  [ NUM_PORTS-1:0] ing_rd;
  logic      [ NUM_PORTS-1:0] ing_wack_valid;
  wr_ack_t   [ NUM_PORTS-1:0] ing_wack;

  // Request crossbar to slices
  logic      [MAX_SLICES-1:0] slc_req_valid;
  logic      [MAX_SLICES-1:0] slc_req_ready;
  line_req_t [MAX_SLICES-1:0] slc_req;

  // Slices to response crossbar
  logic      [MAX_SLICES-1:0] slc_rd_valid;
  logic      [MAX_SLICES-1:0] slc_rd_ready;
  rd_resp_t  [MAX_SLICES-1:0] slc_rd;
  logic      [MAX_SLICES-1:0] slc_wack_valid;
  logic      [MAX_SLICES-1:0] slc_wack_ready;
  wr_ack_t   [MAX_SLICES-1:0] slc_wack;

  // Slices to memory port
  logic      [MAX_SLICES-1:0] slc_mrd_valid;
  logic      [MAX_SLICES-1:0] slc_mrd_ready;
  mem_rd_t   [MAX_SLICES-1:0] slc_mrd;
  logic      [MAX_SLICES-1:0] slc_fill_valid;
  mem_fill_t [MAX_SLICES-1:0] slc_fill;
  logic      [MAX_SLICES-1:0] slc_wb_valid;
  logic      [MAX_SLICES-1:0] slc_wb_ready;
  wb_entry_t [MAX_SLICES-1:0] slc_wb;

  // Slice status
  logic      [MAX_SLICES-1:0] slc_init_done;
  logic      [MAX_SLICES-1:0] slc_idle;
  logic      [MAX_SLICES-1:0] slc_empty;

  // Set walkers and their slices
  logic       [MAX_SLICES-1:0]                 walk_start;
  walk_cmd_t                                   walk_cmd;
  logic       [MAX_SLICES-1:0]                 walk_busy;
  logic       [MAX_SLICES-1:0]                 walk_done;
  logic       [MAX_SLICES-1:0]                 wop_valid;
  logic       [MAX_SLICES-1:0]                 wop_ready;
  walk_op_t   [MAX_SLICES-1:0]                 wop;
  logic       [MAX_SLICES-1:0]                 wres_valid;
  walk_res_t  [MAX_SLICES-1:0]                 wres;
  logic       [MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_valid;
  set_t       [MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_set;
  way_t       [MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_way;
  logic       [MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_addr_valid;
  line_addr_t [MAX_SLICES-1:0][WALK_HOLDS-1:0] hold_addr;
  logic       [MAX_SLICES-1:0][  NUM_MSHR-1:0] slc_mshr_busy;
  logic       [MAX_SLICES-1:0][  NUM_MSHR-1:0] slc_mshr_free;
  logic       [MAX_SLICES-1:0]                 slc_retq_empty;
  logic       [MAX_SLICES-1:0][     WBB_W:0]   slc_wbb_count;
  logic       [MAX_SLICES-1:0]                 slc_wbb_pop;
  logic       [MAX_SLICES-1:0]                 read_grant;
  logic       [MAX_SLICES-1:0]                 read_release;
  logic       [MAX_SLICES-1:0]                 read_done;
  logic       [MAX_SLICES-1:0]                 read_hold;
  logic       [MAX_SLICES-1:0]                 poison_valid;
  poison_rep_t [MAX_SLICES-1:0]                poison;
  logic       [MAX_SLICES-1:0]                 poison_idle;
  logic       [MAX_SLICES-1:0]                 wb_push_valid;
  line_addr_t [MAX_SLICES-1:0]                 wb_push_addr;

  // Maintenance and CAR
  maint_req_t                                  maint_req;
  maint_status_t                               maint_status;

  // Errors, injection and counter events
  logic       [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] slc_err_valid;
  err_rep_t   [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] slc_err;
  logic       [MAX_SLICES-1:0][  CORRECTED_W-1:0] slc_corrected;
  inj_t       [MAX_SLICES-1:0]                    slc_inj;
  logic       [MAX_SLICES-1:0]                    slc_inj_done;
  slice_evt_t [MAX_SLICES-1:0]                    slc_evt;

  // Ingress ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    pt_ingress #(
      .PORT_ID(p)
    ) u_ingress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_mem_ready (mem_ready),
      .i_accept_en (accept_en),
      .i_awvalid   (i_s_awvalid[p]),
      .o_awready   (o_s_awready[p]),
      .i_awid      (i_s_awid[p]),
      .i_awaddr    (i_s_awaddr[p]),
      .i_awlen     (i_s_awlen[p]),
      .i_awsize    (i_s_awsize[p]),
      .i_awburst   (i_s_awburst[p]),
      .i_awuser    (i_s_awuser[p]),
      .i_wvalid    (i_s_wvalid[p]),
      .o_wready    (o_s_wready[p]),
      .i_wdata     (i_s_wdata[p]),
      .i_wstrb     (i_s_wstrb[p]),
      .i_wlast     (i_s_wlast[p]),
      .o_bvalid    (o_s_bvalid[p]),
      .i_bready    (i_s_bready[p]),
      .o_bid       (o_s_bid[p]),
      .o_bresp     (o_s_bresp[p]),
      .i_arvalid   (i_s_arvalid[p]),
      .o_arready   (o_s_arready[p]),
      .i_arid      (i_s_arid[p]),
      .i_araddr    (i_s_araddr[p]),
      .i_arlen     (i_s_arlen[p]),
      .i_arsize    (i_s_arsize[p]),
      .i_arburst   (i_s_arburst[p]),
      .i_aruser    (i_s_aruser[p]),
      .o_rvalid    (o_s_rvalid[p]),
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

  // Crossbars
  pt_req_xbar u_req_xbar (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(ing_req_valid),
    .o_ready(ing_req_ready),
    .i_req  (ing_req),
    .i_slice(ing_req_slice),
    .o_valid(slc_req_valid),
    .i_ready(slc_req_ready),
    .o_req  (slc_req)
  );

  pt_resp_xbar u_resp_xbar (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rd_valid  (slc_rd_valid),
    .o_rd_ready  (slc_rd_ready),
    .i_rd        (slc_rd),
    .i_wack_valid(slc_wack_valid),
    .o_wack_ready(slc_wack_ready),
    .i_wack      (slc_wack),
    .o_rd_valid  (ing_rd_valid),
    .o_rd        (ing_rd),
    .o_wack_valid(ing_wack_valid),
    .o_wack      (ing_wack)
  );

  // Slices
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice
    pt_slice #(
      .SLICE_ID(s)
    ) u_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_mem_ready (mem_ready),
      .i_req_valid (slc_req_valid[s]),
      .o_req_ready (slc_req_ready[s]),
      .i_req       (slc_req[s]),
      .o_rd_valid  (slc_rd_valid[s]),
      .i_rd_ready  (slc_rd_ready[s]),
      .o_rd        (slc_rd[s]),
      .o_wack_valid(slc_wack_valid[s]),
      .i_wack_ready(slc_wack_ready[s]),
      .o_wack      (slc_wack[s]),
      .o_mrd_valid (slc_mrd_valid[s]),
      .i_mrd_ready (slc_mrd_ready[s]),
      .o_mrd       (slc_mrd[s]),
      .i_fill_valid(slc_fill_valid[s]),
      .i_fill      (slc_fill[s]),
      .o_wb_valid  (slc_wb_valid[s]),
      .i_wb_ready  (slc_wb_ready[s]),
      .o_wb        (slc_wb[s]),
      .i_wop_valid      (wop_valid[s]),
      .o_wop_ready      (wop_ready[s]),
      .i_wop            (wop[s]),
      .o_wres_valid     (wres_valid[s]),
      .o_wres           (wres[s]),
      .o_wb_push_valid  (wb_push_valid[s]),
      .o_wb_push_addr   (wb_push_addr[s]),
      .i_hold_valid     (hold_valid[s]),
      .i_hold_set       (hold_set[s]),
      .i_hold_way       (hold_way[s]),
      .i_hold_addr_valid(hold_addr_valid[s]),
      .i_hold_addr      (hold_addr[s]),
      .o_mshr_busy      (slc_mshr_busy[s]),
      .o_mshr_free      (slc_mshr_free[s]),
      .o_retq_empty     (slc_retq_empty[s]),
      .o_wbb_count      (slc_wbb_count[s]),
      .o_wbb_pop        (slc_wbb_pop[s]),
      .o_err_valid      (slc_err_valid[s]),
      .o_err            (slc_err[s]),
      .o_corrected      (slc_corrected[s]),
      .i_inj            (slc_inj[s]),
      .o_inj_done       (slc_inj_done[s]),
      .o_evt            (slc_evt[s]),
      .o_read_grant     (read_grant[s]),
      .o_read_release   (read_release[s]),
      .o_read_done      (read_done[s]),
      .o_poison_valid   (poison_valid[s]),
      .o_poison         (poison[s]),
      .i_read_hold      (read_hold[s]),
      .o_init_done (slc_init_done[s]),
      .o_idle      (slc_idle[s]),
      .o_empty     (slc_empty[s])
    );

    pt_set_walker #(
      .SLICE_ID(s)
    ) u_walker (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_mem_ready      (mem_ready),
      .i_start          (walk_start[s]),
      .i_cmd            (walk_cmd),
      .o_busy           (walk_busy[s]),
      .o_done           (walk_done[s]),
      .o_wop_valid      (wop_valid[s]),
      .i_wop_ready      (wop_ready[s]),
      .o_wop            (wop[s]),
      .i_wres_valid     (wres_valid[s]),
      .i_wres           (wres[s]),
      .o_hold_valid     (hold_valid[s]),
      .o_hold_set       (hold_set[s]),
      .o_hold_way       (hold_way[s]),
      .o_hold_addr_valid(hold_addr_valid[s]),
      .o_hold_addr      (hold_addr[s]),
      .i_mshr_busy      (slc_mshr_busy[s]),
      .i_mshr_free      (slc_mshr_free[s]),
      .i_retq_empty     (slc_retq_empty[s]),
      .i_wbb_count      (slc_wbb_count[s]),
      .i_wbb_pop        (slc_wbb_pop[s]),
      .i_wb_push_valid  (wb_push_valid[s]),
      .i_wb_push_addr   (wb_push_addr[s]),
      .i_read_grant     (read_grant[s]),
      .i_read_release   (read_release[s]),
      .i_read_done      (read_done[s]),
      .i_poison_valid   (poison_valid[s]),
      .i_poison         (poison[s]),
      .o_read_hold      (read_hold[s]),
      .o_poison_idle    (poison_idle[s])
    );
  end

  // Maintenance and CAR controller
  pt_maint_ctrl u_maint_ctrl (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_mem_ready  (mem_ready),
    .i_slices_log2(cfg.slices_log2),
    .i_req        (maint_req),
    .o_status     (maint_status),
    .o_walk_start (walk_start),
    .o_walk_cmd   (walk_cmd),
    .i_walk_busy  (walk_busy),
    .i_walk_done  (walk_done),
    .i_wr_busy    (mem_wr_busy),
    .i_wr_free    (mem_wr_free)
  );

  // Memory port
  pt_mem_port u_mem_port (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_mem_ready (mem_ready),
    .i_rd_valid  (slc_mrd_valid),
    .o_rd_ready  (slc_mrd_ready),
    .i_rd        (slc_mrd),
    .o_fill_valid(slc_fill_valid),
    .o_fill      (slc_fill),
    .i_wb_valid  (slc_wb_valid),
    .o_wb_ready  (slc_wb_ready),
    .i_wb        (slc_wb),
    .o_m_awvalid (o_m_awvalid),
    .i_m_awready (i_m_awready),
    .o_m_awid    (o_m_awid),
    .o_m_awaddr  (o_m_awaddr),
    .o_m_awlen   (o_m_awlen),
    .o_m_awsize  (o_m_awsize),
    .o_m_awburst (o_m_awburst),
    .o_m_awuser  (o_m_awuser),
    .o_m_wvalid  (o_m_wvalid),
    .i_m_wready  (i_m_wready),
    .o_m_wdata   (o_m_wdata),
    .o_m_wstrb   (o_m_wstrb),
    .o_m_wlast   (o_m_wlast),
    .i_m_bvalid  (i_m_bvalid),
    .o_m_bready  (o_m_bready),
    .i_m_bid     (i_m_bid),
    .i_m_bresp   (i_m_bresp),
    .o_m_arvalid (o_m_arvalid),
    .i_m_arready (i_m_arready),
    .o_m_arid    (o_m_arid),
    .o_m_araddr  (o_m_araddr),
    .o_m_arlen   (o_m_arlen),
    .o_m_arsize  (o_m_arsize),
    .o_m_arburst (o_m_arburst),
    .i_m_rvalid  (i_m_rvalid),
    .o_m_rready  (o_m_rready),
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

  // Block status
  assign accept_en   = &slc_init_done;
  assign block_idle  = (&ing_idle) & (&slc_idle) & mem_idle & (&poison_idle);
  assign block_empty = &slc_empty;

  // Register file
  pt_regs u_regs (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_psel     (i_psel),
    .i_penable  (i_penable),
    .i_pwrite   (i_pwrite),
    .i_paddr    (i_paddr),
    .i_pwdata   (i_pwdata),
    .i_pstrb    (i_pstrb),
    .i_pprot    (i_pprot),
    .o_pready   (o_pready),
    .o_prdata   (o_prdata),
    .o_pslverr  (o_pslverr),
    .o_cfg      (cfg),
    .i_init_done(accept_en),
    .i_mem_ready(mem_ready),
    .i_idle     (block_idle),
    .i_empty    (block_empty),
    .i_slice_err_valid(slc_err_valid),
    .i_slice_err      (slc_err),
    .i_corrected      (slc_corrected),
    .i_mem_err_valid  (mem_err_valid),
    .i_mem_err        (mem_err),
    .i_evt            (slc_evt),
    .o_inj            (slc_inj),
    .i_inj_done       (slc_inj_done),
    .o_maint_req      (maint_req),
    .i_maint_status   (maint_status),
    .o_irq_err  (o_irq_err),
    .o_irq_maint(o_irq_maint)
  );

  // Track whether memory has been ready since reset
  logic mem_ready_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_ready_seen_r <= 1'b0;
    end else if (mem_ready) begin
      mem_ready_seen_r <= 1'b1;
    end
  end

  // Initialization: no AXI port accepts before every slice is ready
  a_accept_en_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_en |=> accept_en);

  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !accept_en |-> !(|{o_s_awready, o_s_wready, o_s_arready}));

  // Memory-ready: no manager request before memory is first ready
  a_no_mem_traffic_before_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !mem_ready_seen_r |-> !(o_m_arvalid || o_m_awvalid || o_m_wvalid));

endmodule
