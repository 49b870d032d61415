// Gate-level reset from unknown state

module tb_reset_x;

  import pt_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;
  localparam int unsigned HALF_PERIOD = 5;

  logic                                           i_clk;
  logic                                           i_rst_n;
  logic        [   NUM_PORTS-1:0]                 i_s_awvalid;
  logic        [   NUM_PORTS-1:0]                 o_s_awready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] i_s_awid;
  logic        [   NUM_PORTS-1:0][    ADDR_W-1:0] i_s_awaddr;
  logic        [   NUM_PORTS-1:0][ AXI_LEN_W-1:0] i_s_awlen;
  logic        [   NUM_PORTS-1:0][           2:0] i_s_awsize;
  logic        [   NUM_PORTS-1:0][           1:0] i_s_awburst;
  logic        [   NUM_PORTS-1:0][S_AWUSER_W-1:0] i_s_awuser;
  logic        [   NUM_PORTS-1:0]                 i_s_wvalid;
  logic        [   NUM_PORTS-1:0]                 o_s_wready;
  logic        [   NUM_PORTS-1:0][  S_DATA_W-1:0] i_s_wdata;
  logic        [   NUM_PORTS-1:0][  S_STRB_W-1:0] i_s_wstrb;
  logic        [   NUM_PORTS-1:0]                 i_s_wlast;
  logic        [   NUM_PORTS-1:0]                 o_s_bvalid;
  logic        [   NUM_PORTS-1:0]                 i_s_bready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] o_s_bid;
  logic        [   NUM_PORTS-1:0][           1:0] o_s_bresp;
  logic        [   NUM_PORTS-1:0]                 i_s_arvalid;
  logic        [   NUM_PORTS-1:0]                 o_s_arready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] i_s_arid;
  logic        [   NUM_PORTS-1:0][    ADDR_W-1:0] i_s_araddr;
  logic        [   NUM_PORTS-1:0][ AXI_LEN_W-1:0] i_s_arlen;
  logic        [   NUM_PORTS-1:0][           2:0] i_s_arsize;
  logic        [   NUM_PORTS-1:0][           1:0] i_s_arburst;
  logic        [   NUM_PORTS-1:0][S_ARUSER_W-1:0] i_s_aruser;
  logic        [   NUM_PORTS-1:0]                 o_s_rvalid;
  logic        [   NUM_PORTS-1:0]                 i_s_rready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] o_s_rid;
  logic        [   NUM_PORTS-1:0][  S_DATA_W-1:0] o_s_rdata;
  logic        [   NUM_PORTS-1:0][           1:0] o_s_rresp;
  logic        [   NUM_PORTS-1:0]                 o_s_rlast;
  logic                                           o_m_awvalid;
  logic                                           i_m_awready;
  logic        [      M_ID_W-1:0]                 o_m_awid;
  logic        [      ADDR_W-1:0]                 o_m_awaddr;
  logic        [   AXI_LEN_W-1:0]                 o_m_awlen;
  logic        [             2:0]                 o_m_awsize;
  logic        [             1:0]                 o_m_awburst;
  logic                                           o_m_awuser;
  logic                                           o_m_wvalid;
  logic                                           i_m_wready;
  logic        [    M_DATA_W-1:0]                 o_m_wdata;
  logic        [    M_STRB_W-1:0]                 o_m_wstrb;
  logic                                           o_m_wlast;
  logic                                           i_m_bvalid;
  logic                                           o_m_bready;
  logic        [      M_ID_W-1:0]                 i_m_bid;
  logic        [             1:0]                 i_m_bresp;
  logic                                           o_m_arvalid;
  logic                                           i_m_arready;
  logic        [      M_ID_W-1:0]                 o_m_arid;
  logic        [      ADDR_W-1:0]                 o_m_araddr;
  logic        [   AXI_LEN_W-1:0]                 o_m_arlen;
  logic        [             2:0]                 o_m_arsize;
  logic        [             1:0]                 o_m_arburst;
  logic                                           i_m_rvalid;
  logic                                           o_m_rready;
  logic        [      M_ID_W-1:0]                 i_m_rid;
  logic        [    M_DATA_W-1:0]                 i_m_rdata;
  logic        [             1:0]                 i_m_rresp;
  logic                                           i_m_rlast;
  logic                                           i_psel;
  logic                                           i_penable;
  logic                                           i_pwrite;
  logic        [  APB_ADDR_W-1:0]                 i_paddr;
  logic        [  APB_DATA_W-1:0]                 i_pwdata;
  logic        [APB_DATA_W/8-1:0]                 i_pstrb;
  logic        [             2:0]                 i_pprot;
  logic                                           o_pready;
  logic        [  APB_DATA_W-1:0]                 o_prdata;
  logic                                           o_pslverr;
  logic                                           o_irq_err;
  logic                                           o_irq_maint;
  logic                                           i_mem_ready;

  int unsigned                                    unknown_cycles;

  pt_llc u_dut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_s_awvalid(i_s_awvalid),
    .o_s_awready(o_s_awready),
    .i_s_awid   (i_s_awid),
    .i_s_awaddr (i_s_awaddr),
    .i_s_awlen  (i_s_awlen),
    .i_s_awsize (i_s_awsize),
    .i_s_awburst(i_s_awburst),
    .i_s_awuser (i_s_awuser),
    .i_s_wvalid (i_s_wvalid),
    .o_s_wready (o_s_wready),
    .i_s_wdata  (i_s_wdata),
    .i_s_wstrb  (i_s_wstrb),
    .i_s_wlast  (i_s_wlast),
    .o_s_bvalid (o_s_bvalid),
    .i_s_bready (i_s_bready),
    .o_s_bid    (o_s_bid),
    .o_s_bresp  (o_s_bresp),
    .i_s_arvalid(i_s_arvalid),
    .o_s_arready(o_s_arready),
    .i_s_arid   (i_s_arid),
    .i_s_araddr (i_s_araddr),
    .i_s_arlen  (i_s_arlen),
    .i_s_arsize (i_s_arsize),
    .i_s_arburst(i_s_arburst),
    .i_s_aruser (i_s_aruser),
    .o_s_rvalid (o_s_rvalid),
    .i_s_rready (i_s_rready),
    .o_s_rid    (o_s_rid),
    .o_s_rdata  (o_s_rdata),
    .o_s_rresp  (o_s_rresp),
    .o_s_rlast  (o_s_rlast),
    .o_m_awvalid(o_m_awvalid),
    .i_m_awready(i_m_awready),
    .o_m_awid   (o_m_awid),
    .o_m_awaddr (o_m_awaddr),
    .o_m_awlen  (o_m_awlen),
    .o_m_awsize (o_m_awsize),
    .o_m_awburst(o_m_awburst),
    .o_m_awuser (o_m_awuser),
    .o_m_wvalid (o_m_wvalid),
    .i_m_wready (i_m_wready),
    .o_m_wdata  (o_m_wdata),
    .o_m_wstrb  (o_m_wstrb),
    .o_m_wlast  (o_m_wlast),
    .i_m_bvalid (i_m_bvalid),
    .o_m_bready (o_m_bready),
    .i_m_bid    (i_m_bid),
    .i_m_bresp  (i_m_bresp),
    .o_m_arvalid(o_m_arvalid),
    .i_m_arready(i_m_arready),
    .o_m_arid   (o_m_arid),
    .o_m_araddr (o_m_araddr),
    .o_m_arlen  (o_m_arlen),
    .o_m_arsize (o_m_arsize),
    .o_m_arburst(o_m_arburst),
    .i_m_rvalid (i_m_rvalid),
    .o_m_rready (o_m_rready),
    .i_m_rid    (i_m_rid),
    .i_m_rdata  (i_m_rdata),
    .i_m_rresp  (i_m_rresp),
    .i_m_rlast  (i_m_rlast),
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
    .o_irq_err  (o_irq_err),
    .o_irq_maint(o_irq_maint),
    .i_mem_ready(i_mem_ready)
  );

  // Name every control output that is unknown
  function automatic int unsigned report_unknown(input string when);
    int unsigned count;
    count = 0;
    if ($isunknown(o_s_awready)) begin
      $display("tb_reset_x: %s: o_s_awready is unknown (%b)", when, o_s_awready);
      count++;
    end
    if ($isunknown(o_s_wready)) begin
      $display("tb_reset_x: %s: o_s_wready is unknown (%b)", when, o_s_wready);
      count++;
    end
    if ($isunknown(o_s_bvalid)) begin
      $display("tb_reset_x: %s: o_s_bvalid is unknown (%b)", when, o_s_bvalid);
      count++;
    end
    if ($isunknown(o_s_arready)) begin
      $display("tb_reset_x: %s: o_s_arready is unknown (%b)", when, o_s_arready);
      count++;
    end
    if ($isunknown(o_s_rvalid)) begin
      $display("tb_reset_x: %s: o_s_rvalid is unknown (%b)", when, o_s_rvalid);
      count++;
    end
    if ($isunknown(o_m_awvalid)) begin
      $display("tb_reset_x: %s: o_m_awvalid is unknown (%b)", when, o_m_awvalid);
      count++;
    end
    if ($isunknown(o_m_wvalid)) begin
      $display("tb_reset_x: %s: o_m_wvalid is unknown (%b)", when, o_m_wvalid);
      count++;
    end
    if ($isunknown(o_m_bready)) begin
      $display("tb_reset_x: %s: o_m_bready is unknown (%b)", when, o_m_bready);
      count++;
    end
    if ($isunknown(o_m_arvalid)) begin
      $display("tb_reset_x: %s: o_m_arvalid is unknown (%b)", when, o_m_arvalid);
      count++;
    end
    if ($isunknown(o_m_rready)) begin
      $display("tb_reset_x: %s: o_m_rready is unknown (%b)", when, o_m_rready);
      count++;
    end
    if ($isunknown(o_pready)) begin
      $display("tb_reset_x: %s: o_pready is unknown (%b)", when, o_pready);
      count++;
    end
    if ($isunknown(o_irq_err)) begin
      $display("tb_reset_x: %s: o_irq_err is unknown (%b)", when, o_irq_err);
      count++;
    end
    if ($isunknown(o_irq_maint)) begin
      $display("tb_reset_x: %s: o_irq_maint is unknown (%b)", when, o_irq_maint);
      count++;
    end
    return count;
  endfunction

  // Run the clock
  initial begin
    i_clk = 1'b0;
    forever #HALF_PERIOD i_clk = !i_clk;
  end

  initial begin
    // Hold reset with every input idle and the state unknown
    i_rst_n     = '0;
    i_s_awvalid = '0;
    i_s_awid    = '0;
    i_s_awaddr  = '0;
    i_s_awlen   = '0;
    i_s_awsize  = '0;
    i_s_awburst = '0;
    i_s_awuser  = '0;
    i_s_wvalid  = '0;
    i_s_wdata   = '0;
    i_s_wstrb   = '0;
    i_s_wlast   = '0;
    i_s_bready  = '0;
    i_s_arvalid = '0;
    i_s_arid    = '0;
    i_s_araddr  = '0;
    i_s_arlen   = '0;
    i_s_arsize  = '0;
    i_s_arburst = '0;
    i_s_aruser  = '0;
    i_s_rready  = '0;
    i_m_awready = '0;
    i_m_wready  = '0;
    i_m_bvalid  = '0;
    i_m_bid     = '0;
    i_m_bresp   = '0;
    i_m_arready = '0;
    i_m_rvalid  = '0;
    i_m_rid     = '0;
    i_m_rdata   = '0;
    i_m_rresp   = '0;
    i_m_rlast   = '0;
    i_psel      = '0;
    i_penable   = '0;
    i_pwrite    = '0;
    i_paddr     = '0;
    i_pwdata    = '0;
    i_pstrb     = '0;
    i_pprot     = '0;
    i_mem_ready = '0;
    #1
    $display(
        "tb_reset_x: %0d control outputs unknown before the first clock",
        report_unknown(
            "before the first clock"
        )
    );
    $display("tb_reset_x: reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge i_clk);

    // Release reset and memory-ready, then watch the control outputs
    #1 i_rst_n = 1'b1;
    i_mem_ready    = 1'b1;
    unknown_cycles = 0;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge i_clk);
      if (report_unknown($sformatf("cycle %0d after reset", cycle)) != 0) begin
        unknown_cycles++;
      end
      if (cycle % 50 == 0) begin
        $display("tb_reset_x: cycle %0d after reset checked", cycle);
      end
    end

    if (unknown_cycles != 0) begin
      $error("tb_reset_x: FAILED, control outputs unknown in %0d of %0d cycles", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      $display("tb_reset_x: passed, every control output known for %0d cycles after reset",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
