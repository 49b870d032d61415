// Ingress port

module pt_ingress
  import pt_pkg::*;
  import pt_ingress_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input cfg_t i_cfg,
  input logic i_mem_ready,
  input logic i_accept_en,

  // Low while either stage of the block reset is low; every valid and ready of the port, both
  // ways, is held low meanwhile
  input logic i_port_en,

  // AXI4 subordinate
  input  logic                  i_awvalid,
  output logic                  o_awready,
  input  logic [    S_ID_W-1:0] i_awid,
  input  logic [    ADDR_W-1:0] i_awaddr,
  input  logic [ AXI_LEN_W-1:0] i_awlen,
  input  logic [           2:0] i_awsize,
  input  logic [           1:0] i_awburst,
  input  logic [S_AWUSER_W-1:0] i_awuser,
  input  logic                  i_wvalid,
  output logic                  o_wready,
  input  logic [  S_DATA_W-1:0] i_wdata,
  input  logic [  S_STRB_W-1:0] i_wstrb,
  input  logic                  i_wlast,
  output logic                  o_bvalid,
  input  logic                  i_bready,
  output logic [    S_ID_W-1:0] o_bid,
  output logic [           1:0] o_bresp,
  input  logic                  i_arvalid,
  output logic                  o_arready,
  input  logic [    S_ID_W-1:0] i_arid,
  input  logic [    ADDR_W-1:0] i_araddr,
  input  logic [ AXI_LEN_W-1:0] i_arlen,
  input  logic [           2:0] i_arsize,
  input  logic [           1:0] i_arburst,
  input  logic [S_ARUSER_W-1:0] i_aruser,
  output logic                  o_rvalid,
  input  logic                  i_rready,
  output logic [    S_ID_W-1:0] o_rid,
  output logic [  S_DATA_W-1:0] o_rdata,
  output logic [           1:0] o_rresp,
  output logic                  o_rlast,

  // Line requests to the request crossbar
  output logic      o_req_valid,
  input  logic      i_req_ready,
  output line_req_t o_req,
  output slice_t    o_req_slice,

  // Responses from the response crossbar, never back-pressured
  input logic     i_rd_valid,
  input rd_resp_t i_rd,
  input logic     i_wack_valid,
  input wr_ack_t  i_wack,

  output logic o_idle
);

  localparam int unsigned REQ_W = $bits(line_req_t) + SLICE_W;

  // AXI handshakes on the inner side of the reset gate
  logic                       awvalid;
  logic                       awready;
  logic                       wvalid;
  logic                       wready;
  logic                       bvalid;
  logic                       bready;
  logic                       arvalid;
  logic                       arready;
  logic                       rvalid;
  logic                       rready;

  // Window bounds
  car_bounds_t                car_bounds;
  stash_bounds_t              stash_bounds;
  stash_layout_t              stash_layout;
  logic                       car_steady;
  logic                       stash_steady;

  // Read side
  logic                       rd_req_valid;
  logic                       rd_take;
  line_req_t                  rd_req;
  slice_t                     rd_req_slice;
  logic                       rd_idle;
  logic          [   ROB_W:0] free_slots;
  rob_ptr_t                   alloc_ptr;
  burst_idx_t                 alloc_burst;
  burst_idx_t                 own_burst;
  logic                       desc_full;
  logic                       alloc_valid;
  burst_lines_t               alloc_lines;
  rob_burst_t                 alloc_desc;
  logic                       rob_idle;

  // Write side
  logic                       wr_req_valid;
  logic                       wr_take;
  line_req_t                  wr_req;
  slice_t                     wr_req_slice;
  logic                       wr_idle;
  logic                       trk_full;
  wtrk_idx_t                  trk_idx;
  logic                       trk_alloc;
  logic          [S_ID_W-1:0] trk_id;
  logic                       trk_err;
  logic                       trk_wdone;
  wtrk_idx_t                  trk_wdone_idx;
  burst_lines_t               trk_wdone_sent;
  logic                       trk_idle;

  // Request output
  logic                       out_ready;
  logic                       out_empty;
  logic                       write_first_r;
  logic          [ REQ_W-1:0] out_in;
  logic          [ REQ_W-1:0] out_data;

  // Hold the handshakes while the reset is on its way
  assign awvalid   = i_awvalid && i_port_en;
  assign wvalid    = i_wvalid && i_port_en;
  assign bready    = i_bready && i_port_en;
  assign arvalid   = i_arvalid && i_port_en;
  assign rready    = i_rready && i_port_en;
  assign o_awready = awready && i_port_en;
  assign o_wready  = wready && i_port_en;
  assign o_bvalid  = bvalid && i_port_en;
  assign o_arready = arready && i_port_en;
  assign o_rvalid  = rvalid && i_port_en;

  // Register the CAR and stash windows
  pt_ingress_window #(
    .PORT_ID(PORT_ID)
  ) u_window (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .o_car         (car_bounds),
    .o_stash       (stash_bounds),
    .o_layout      (stash_layout),
    .o_car_steady  (car_steady),
    .o_stash_steady(stash_steady)
  );

  // Split reads into line requests
  pt_ingress_rd #(
    .PORT_ID(PORT_ID)
  ) u_rd (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slices_log2(i_cfg.slices_log2),
    .i_mem_ready  (i_mem_ready),
    .i_accept_en  (i_accept_en),
    .i_car        (car_bounds),
    .i_car_steady (car_steady),
    .i_car_live   (i_cfg.car_live),
    .i_arvalid    (arvalid),
    .o_arready    (arready),
    .i_arid       (i_arid),
    .i_araddr     (i_araddr),
    .i_arlen      (i_arlen),
    .i_arsize     (i_arsize),
    .i_arburst    (i_arburst),
    .i_aruser     (i_aruser),
    .i_free_slots (free_slots),
    .i_alloc_ptr  (alloc_ptr),
    .i_alloc_burst(alloc_burst),
    .i_desc_full  (desc_full),
    .o_alloc_valid(alloc_valid),
    .o_alloc_lines(alloc_lines),
    .o_alloc_desc (alloc_desc),
    .o_own_burst  (own_burst),
    .o_req_valid  (rd_req_valid),
    .i_req_take   (rd_take),
    .o_req        (rd_req),
    .o_req_slice  (rd_req_slice),
    .o_idle       (rd_idle)
  );

  // Reorder read lines and drive R
  pt_rob u_rob (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_free_slots (free_slots),
    .o_alloc_ptr  (alloc_ptr),
    .o_alloc_burst(alloc_burst),
    .o_desc_full  (desc_full),
    .i_alloc_valid(alloc_valid),
    .i_alloc_lines(alloc_lines),
    .i_alloc_desc (alloc_desc),
    .i_own_valid  (rd_take),
    .i_own_slot   (rd_req.tag),
    .i_own_burst  (own_burst),
    .i_rd_valid   (i_rd_valid),
    .i_rd         (i_rd),
    .o_rvalid     (rvalid),
    .i_rready     (rready),
    .o_rid        (o_rid),
    .o_rdata      (o_rdata),
    .o_rresp      (o_rresp),
    .o_rlast      (o_rlast),
    .o_idle       (rob_idle)
  );

  // Gather writes into lines
  pt_ingress_wr #(
    .PORT_ID(PORT_ID)
  ) u_wr (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_slices_log2   (i_cfg.slices_log2),
    .i_mem_ready     (i_mem_ready),
    .i_accept_en     (i_accept_en),
    .i_car           (car_bounds),
    .i_car_steady    (car_steady),
    .i_car_live      (i_cfg.car_live),
    .i_stash         (stash_bounds),
    .i_layout        (stash_layout),
    .i_stash_steady  (stash_steady),
    .i_awvalid       (awvalid),
    .o_awready       (awready),
    .i_awid          (i_awid),
    .i_awaddr        (i_awaddr),
    .i_awlen         (i_awlen),
    .i_awsize        (i_awsize),
    .i_awburst       (i_awburst),
    .i_awpart        (i_awuser[PART_W-1:0]),
    .i_awhint        (i_awuser[S_AWUSER_W-1]),
    .i_wvalid        (wvalid),
    .o_wready        (wready),
    .i_wdata         (i_wdata),
    .i_wstrb         (i_wstrb),
    .i_wlast         (i_wlast),
    .i_trk_full      (trk_full),
    .i_trk_idx       (trk_idx),
    .o_trk_alloc     (trk_alloc),
    .o_trk_id        (trk_id),
    .o_trk_err       (trk_err),
    .o_trk_wdone     (trk_wdone),
    .o_trk_wdone_idx (trk_wdone_idx),
    .o_trk_wdone_sent(trk_wdone_sent),
    .o_req_valid     (wr_req_valid),
    .i_req_take      (wr_take),
    .o_req           (wr_req),
    .o_req_slice     (wr_req_slice),
    .o_idle          (wr_idle)
  );

  // Track write commits and drive B
  pt_wtrk u_wtrk (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc_valid(trk_alloc),
    .i_alloc_id   (trk_id),
    .i_alloc_err  (trk_err),
    .o_alloc_idx  (trk_idx),
    .o_full       (trk_full),
    .i_wdone_valid(trk_wdone),
    .i_wdone_idx  (trk_wdone_idx),
    .i_wdone_sent (trk_wdone_sent),
    .i_wack_valid (i_wack_valid),
    .i_wack       (i_wack),
    .o_bvalid     (bvalid),
    .i_bready     (bready),
    .o_bid        (o_bid),
    .o_bresp      (o_bresp),
    .o_idle       (trk_idle)
  );

  // Alternate reads and writes onto the request output. The output buffer passes a request
  // straight to the request crossbar when it holds none, so the crossbar arbitrates in front
  // of the buffer's register and the slice's capture flop costs no cycle.
  assign rd_take = out_ready && rd_req_valid && (!wr_req_valid || !write_first_r);
  assign wr_take = out_ready && wr_req_valid && (!rd_req_valid || write_first_r);
  assign out_in  = wr_take ? {wr_req, wr_req_slice} : {rd_req, rd_req_slice};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_first_r <= 1'b0;
    end else if (rd_take) begin
      write_first_r <= 1'b1;
    end else if (wr_take) begin
      write_first_r <= 1'b0;
    end
  end

  pt_ingress_skid #(
    .WIDTH(REQ_W)
  ) u_req_skid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(rd_take || wr_take),
    .o_ready(out_ready),
    .i_data (out_in),
    .o_valid(o_req_valid),
    .i_ready(i_req_ready),
    .o_data (out_data),
    .o_empty(out_empty)
  );

  assign {o_req, o_req_slice} = out_data;

  assign o_idle               = rd_idle && rob_idle && wr_idle && trk_idle && out_empty;

`ifndef SYNTHESIS
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_take && wr_take));

  a_rd_for_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> i_rd.port == port_t'(PORT_ID));

  a_wack_for_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wack_valid |-> i_wack.port == port_t'(PORT_ID));

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      {o_req, o_req_slice}
  ));

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_port_en |-> !o_awready && !o_wready && !o_arready && !o_bvalid && !o_rvalid);

  a_ready_low_before_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_accept_en |-> !o_awready && !o_wready && !o_arready);
`endif

endmodule
