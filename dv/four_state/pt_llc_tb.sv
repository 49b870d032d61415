// Four-state top-level testbench

module pt_llc_tb
  import pt_pkg::*;
();

  // Pin image widths, in the order of the concatenations below
  localparam int unsigned SUB_IN_W = 1 + S_ID_W + ADDR_W + AXI_LEN_W + 3 + 2 + S_AWUSER_W + 1 +
      S_DATA_W + S_STRB_W + 1 + 1 + 1 + S_ID_W + ADDR_W + AXI_LEN_W + 3 + 2 + S_ARUSER_W + 1;
  localparam int unsigned MGR_IN_W = 1 + 1 + 1 + M_ID_W + 2 + 1 + 1 + M_ID_W + M_DATA_W + 2 + 1;
  localparam int unsigned APB_IN_W = 3 + APB_ADDR_W + APB_DATA_W + APB_DATA_W / 8 + 3;
  localparam int unsigned IN_W = 1 + NUM_PORTS * SUB_IN_W + MGR_IN_W + APB_IN_W + 1;
  localparam int unsigned SUB_OUT_W = 1 + 1 + 1 + S_ID_W + 2 + 1 + 1 + S_ID_W + S_DATA_W + 2 + 1;
  localparam int unsigned MGR_OUT_W = 1 + M_ID_W + ADDR_W + AXI_LEN_W + 3 + 2 + 1 + 1 + M_DATA_W +
      M_STRB_W + 1 + 1 + 1 + M_ID_W + ADDR_W + AXI_LEN_W + 3 + 2 + 1;
  localparam int unsigned APB_OUT_W = 1 + APB_DATA_W + 1;
  localparam int unsigned OUT_W = NUM_PORTS * SUB_OUT_W + MGR_OUT_W + APB_OUT_W + 2;

  import "DPI-C" context task tb_run(
    input  string  test,
    input  longint seed,
    input  int     in_width,
    input  int     out_width,
    input  int     expect_fail,
    output int     passed
  );

  export "DPI-C" task tb_apply;
  export "DPI-C" task tb_tick;
  export "DPI-C" function tb_plusarg;

  logic                                           clk;
  bit                                             checking;
  int unsigned                                    reset_edges;
  logic                                           rst_n;
  logic        [   NUM_PORTS-1:0]                 s_awvalid;
  logic        [   NUM_PORTS-1:0]                 s_awready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] s_awid;
  logic        [   NUM_PORTS-1:0][    ADDR_W-1:0] s_awaddr;
  logic        [   NUM_PORTS-1:0][ AXI_LEN_W-1:0] s_awlen;
  logic        [   NUM_PORTS-1:0][           2:0] s_awsize;
  logic        [   NUM_PORTS-1:0][           1:0] s_awburst;
  logic        [   NUM_PORTS-1:0][S_AWUSER_W-1:0] s_awuser;
  logic        [   NUM_PORTS-1:0]                 s_wvalid;
  logic        [   NUM_PORTS-1:0]                 s_wready;
  logic        [   NUM_PORTS-1:0][  S_DATA_W-1:0] s_wdata;
  logic        [   NUM_PORTS-1:0][  S_STRB_W-1:0] s_wstrb;
  logic        [   NUM_PORTS-1:0]                 s_wlast;
  logic        [   NUM_PORTS-1:0]                 s_bvalid;
  logic        [   NUM_PORTS-1:0]                 s_bready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] s_bid;
  logic        [   NUM_PORTS-1:0][           1:0] s_bresp;
  logic        [   NUM_PORTS-1:0]                 s_arvalid;
  logic        [   NUM_PORTS-1:0]                 s_arready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] s_arid;
  logic        [   NUM_PORTS-1:0][    ADDR_W-1:0] s_araddr;
  logic        [   NUM_PORTS-1:0][ AXI_LEN_W-1:0] s_arlen;
  logic        [   NUM_PORTS-1:0][           2:0] s_arsize;
  logic        [   NUM_PORTS-1:0][           1:0] s_arburst;
  logic        [   NUM_PORTS-1:0][S_ARUSER_W-1:0] s_aruser;
  logic        [   NUM_PORTS-1:0]                 s_rvalid;
  logic        [   NUM_PORTS-1:0]                 s_rready;
  logic        [   NUM_PORTS-1:0][    S_ID_W-1:0] s_rid;
  logic        [   NUM_PORTS-1:0][  S_DATA_W-1:0] s_rdata;
  logic        [   NUM_PORTS-1:0][           1:0] s_rresp;
  logic        [   NUM_PORTS-1:0]                 s_rlast;
  logic                                           m_awvalid;
  logic                                           m_awready;
  logic        [      M_ID_W-1:0]                 m_awid;
  logic        [      ADDR_W-1:0]                 m_awaddr;
  logic        [   AXI_LEN_W-1:0]                 m_awlen;
  logic        [             2:0]                 m_awsize;
  logic        [             1:0]                 m_awburst;
  logic                                           m_awuser;
  logic                                           m_wvalid;
  logic                                           m_wready;
  logic        [    M_DATA_W-1:0]                 m_wdata;
  logic        [    M_STRB_W-1:0]                 m_wstrb;
  logic                                           m_wlast;
  logic                                           m_bvalid;
  logic                                           m_bready;
  logic        [      M_ID_W-1:0]                 m_bid;
  logic        [             1:0]                 m_bresp;
  logic                                           m_arvalid;
  logic                                           m_arready;
  logic        [      M_ID_W-1:0]                 m_arid;
  logic        [      ADDR_W-1:0]                 m_araddr;
  logic        [   AXI_LEN_W-1:0]                 m_arlen;
  logic        [             2:0]                 m_arsize;
  logic        [             1:0]                 m_arburst;
  logic                                           m_rvalid;
  logic                                           m_rready;
  logic        [      M_ID_W-1:0]                 m_rid;
  logic        [    M_DATA_W-1:0]                 m_rdata;
  logic        [             1:0]                 m_rresp;
  logic                                           m_rlast;
  logic                                           psel;
  logic                                           penable;
  logic                                           pwrite;
  logic        [  APB_ADDR_W-1:0]                 paddr;
  logic        [  APB_DATA_W-1:0]                 pwdata;
  logic        [APB_DATA_W/8-1:0]                 pstrb;
  logic        [             2:0]                 pprot;
  logic                                           pready;
  logic        [  APB_DATA_W-1:0]                 prdata;
  logic                                           pslverr;
  logic                                           irq_err;
  logic                                           irq_maint;
  logic                                           mem_ready;

  pt_llc u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_s_awvalid(s_awvalid),
    .o_s_awready(s_awready),
    .i_s_awid   (s_awid),
    .i_s_awaddr (s_awaddr),
    .i_s_awlen  (s_awlen),
    .i_s_awsize (s_awsize),
    .i_s_awburst(s_awburst),
    .i_s_awuser (s_awuser),
    .i_s_wvalid (s_wvalid),
    .o_s_wready (s_wready),
    .i_s_wdata  (s_wdata),
    .i_s_wstrb  (s_wstrb),
    .i_s_wlast  (s_wlast),
    .o_s_bvalid (s_bvalid),
    .i_s_bready (s_bready),
    .o_s_bid    (s_bid),
    .o_s_bresp  (s_bresp),
    .i_s_arvalid(s_arvalid),
    .o_s_arready(s_arready),
    .i_s_arid   (s_arid),
    .i_s_araddr (s_araddr),
    .i_s_arlen  (s_arlen),
    .i_s_arsize (s_arsize),
    .i_s_arburst(s_arburst),
    .i_s_aruser (s_aruser),
    .o_s_rvalid (s_rvalid),
    .i_s_rready (s_rready),
    .o_s_rid    (s_rid),
    .o_s_rdata  (s_rdata),
    .o_s_rresp  (s_rresp),
    .o_s_rlast  (s_rlast),
    .o_m_awvalid(m_awvalid),
    .i_m_awready(m_awready),
    .o_m_awid   (m_awid),
    .o_m_awaddr (m_awaddr),
    .o_m_awlen  (m_awlen),
    .o_m_awsize (m_awsize),
    .o_m_awburst(m_awburst),
    .o_m_awuser (m_awuser),
    .o_m_wvalid (m_wvalid),
    .i_m_wready (m_wready),
    .o_m_wdata  (m_wdata),
    .o_m_wstrb  (m_wstrb),
    .o_m_wlast  (m_wlast),
    .i_m_bvalid (m_bvalid),
    .o_m_bready (m_bready),
    .i_m_bid    (m_bid),
    .i_m_bresp  (m_bresp),
    .o_m_arvalid(m_arvalid),
    .i_m_arready(m_arready),
    .o_m_arid   (m_arid),
    .o_m_araddr (m_araddr),
    .o_m_arlen  (m_arlen),
    .o_m_arsize (m_arsize),
    .o_m_arburst(m_arburst),
    .i_m_rvalid (m_rvalid),
    .o_m_rready (m_rready),
    .i_m_rid    (m_rid),
    .i_m_rdata  (m_rdata),
    .i_m_rresp  (m_rresp),
    .i_m_rlast  (m_rlast),
    .i_psel     (psel),
    .i_penable  (penable),
    .i_pwrite   (pwrite),
    .i_paddr    (paddr),
    .i_pwdata   (pwdata),
    .i_pstrb    (pstrb),
    .i_pprot    (pprot),
    .o_pready   (pready),
    .o_prdata   (prdata),
    .o_pslverr  (pslverr),
    .o_irq_err  (irq_err),
    .o_irq_maint(irq_maint),
    .i_mem_ready(mem_ready)
  );

  // Drive the inputs with the falling edge, settle and return the outputs
  task automatic tb_apply(input bit [IN_W-1:0] inputs, output logic [OUT_W-1:0] outputs);
    clk = 1'b0;
    {rst_n, s_awvalid, s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awuser, s_wvalid,
     s_wdata, s_wstrb, s_wlast, s_bready, s_arvalid, s_arid, s_araddr, s_arlen, s_arsize,
     s_arburst, s_aruser, s_rready, m_awready, m_wready, m_bvalid, m_bid, m_bresp, m_arready,
     m_rvalid, m_rid, m_rdata, m_rresp, m_rlast, psel, penable, pwrite, paddr, pwdata, pstrb,
     pprot, mem_ready} = inputs;
    #1;
    outputs = {
      s_awready,
      s_wready,
      s_bvalid,
      s_bid,
      s_bresp,
      s_arready,
      s_rvalid,
      s_rid,
      s_rdata,
      s_rresp,
      s_rlast,
      m_awvalid,
      m_awid,
      m_awaddr,
      m_awlen,
      m_awsize,
      m_awburst,
      m_awuser,
      m_wvalid,
      m_wdata,
      m_wstrb,
      m_wlast,
      m_bready,
      m_arvalid,
      m_arid,
      m_araddr,
      m_arlen,
      m_arsize,
      m_arburst,
      m_rready,
      pready,
      prdata,
      pslverr,
      irq_err,
      irq_maint
    };
  endtask

  // Rising clock edge
  task automatic tb_tick();
    clk = 1'b1;
    #1;

    // Start checking once three clock edges have seen reset, because the block reset reaches
    // the units through two register stages that start unknown
    if (!checking) begin
      reset_edges = rst_n ? 0 : reset_edges + 1;
      if (reset_edges == 3) begin
        checking = 1'b1;
        $asserton;
      end
    end
  endtask

  // Value of a plusarg NAME=VALUE; 0 when it is absent
  function automatic int tb_plusarg(input string name, output string value);
    value = "";
    return $value$plusargs({name, "=%s"}, value);
  endfunction

  // Plant an unknown interrupt output from cycle N, for the check of the check
  initial begin
    int plant_cycle;
    if ($value$plusargs("plant_x=%d", plant_cycle)) begin
      #(2 * plant_cycle);
      force irq_err = 1'bx;
    end
  end

  // Run the C++ test to its end
  initial begin
    string  test;
    longint seed;
    int     passed;
    // Registers are unknown until the reset has reached them, so hold the assertions off
    $assertoff;
    clk  = 1'b0;
    test = "";
    seed = 1;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    tb_run(test, seed, IN_W, OUT_W, int'($test$plusargs("expect_fail")), passed);
    if (passed == 0) begin
      $error("test %s seed %0d failed", test, seed);
    end
    $finish;
  end

endmodule
