// Block cover points

module pt_cover_top
  import pt_pkg::*;
(
  input logic                                           i_clk,
  input logic                                           i_rst_n,
  input cfg_t                                           i_cfg,
  input logic                                           i_mem_ready,
  input logic       [ NUM_PORTS-1:0]                    i_arvalid,
  input logic       [ NUM_PORTS-1:0]                    i_awvalid,
  input logic       [ NUM_PORTS-1:0]                    i_wvalid,
  input logic       [ NUM_PORTS-1:0]                    i_port_idle,
  input logic       [MAX_SLICES-1:0]                    i_req_valid,
  input logic       [MAX_SLICES-1:0]                    i_init_done,
  input logic       [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] i_err_valid,
  input err_rep_t   [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] i_err,
  input logic       [MAX_SLICES-1:0][  CORRECTED_W-1:0] i_corrected,
  input logic                                           i_mem_err_valid,
  input err_rep_t                                       i_mem_err,
  input maint_req_t                                     i_maint,
  input logic                                           i_m_awvalid,
  input logic                                           i_m_awready,
  input logic                                           i_m_wvalid,
  input logic                                           i_m_wready,
  input logic                                           i_m_wlast,
  input logic                                           i_m_bvalid,
  input logic                                           i_m_bready,
  input logic                                           i_m_arvalid,
  input logic                                           i_m_arready,
  input logic                                           i_m_rvalid,
  input logic                                           i_m_rready,
  input logic                                           i_m_rlast
);

  localparam int unsigned RADIO_FIRST = 1;
  localparam int unsigned RADIO_LAST = 3;

  // Errors reported by kind
  logic [3:0] err_kind;
  logic       corrected;

  always_comb begin
    err_kind  = '0;
    corrected = 1'b0;
    for (int s = 0; s < MAX_SLICES; s++) begin
      for (int i = 0; i < SLICE_ERR_SRC; i++) begin
        if (i_err_valid[s][i]) err_kind[i_err[s][i].kind] = 1'b1;
      end
      if (i_corrected[s] != '0) corrected = 1'b1;
    end
    if (i_mem_err_valid) err_kind[i_mem_err.kind] = 1'b1;
  end

  // Manager transactions open: reads without RLAST, writes without B, AW without its last W
  logic [8:0] reads_open_r;
  logic [8:0] writes_open_r;
  logic [8:0] aw_open_r;
  logic       ar_take;
  logic       aw_take;
  logic       wlast_take;

  assign ar_take    = i_m_arvalid && i_m_arready;
  assign aw_take    = i_m_awvalid && i_m_awready;
  assign wlast_take = i_m_wvalid && i_m_wready && i_m_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r  <= '0;
      writes_open_r <= '0;
      aw_open_r     <= '0;
    end else begin
      reads_open_r  <= reads_open_r + 9'(ar_take) - 9'(i_m_rvalid && i_m_rready && i_m_rlast);
      writes_open_r <= writes_open_r + 9'(aw_take) - 9'(i_m_bvalid && i_m_bready);
      aw_open_r     <= aw_open_r + 9'(aw_take) - 9'(wlast_take);
    end
  end

  // MSHRs valid over every slice
  logic [$clog2(MAX_SLICES*NUM_MSHR+1)-1:0]               misses_open;
  logic [                   MAX_SLICES-1:0][NUM_MSHR-1:0] mshr_valid;

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice_mshr
    assign mshr_valid[s] = g_slice[s].u_slice.u_core.mshr_valid;
  end

  always_comb begin
    misses_open = '0;
    for (int s = 0; s < MAX_SLICES; s++)
    misses_open += $bits(misses_open)'($countones(mshr_valid[s]));
  end

  // Enabled slices with traffic
  c_slices_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.enable && i_cfg.slices_log2 == 2'd0 && |i_req_valid);
  c_slices_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.enable && i_cfg.slices_log2 == 2'd1 && |i_req_valid);
  c_slices_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.enable && i_cfg.slices_log2 == 2'd2 && |i_req_valid);

  // Error kinds
  c_err_data_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) corrected);
  c_err_data_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_kind[ERR_DATA_UE]);
  c_err_tag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_kind[ERR_TAG]);
  c_err_mem_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_kind[ERR_MEM_READ]);
  c_err_mem_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_kind[ERR_MEM_WRITE]);

  // Maintenance scopes and operations
  c_maint_range_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_RANGE, 2'd1));
  c_maint_range_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_RANGE, 2'd2));
  c_maint_range_clean_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_RANGE, 2'd3));
  c_maint_part_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_PART, 2'd1));
  c_maint_part_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_PART, 2'd2));
  c_maint_part_clean_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_PART, 2'd3));
  c_maint_setway_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_SETWAY, 2'd1));
  c_maint_setway_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_SETWAY, 2'd2));
  c_maint_setway_clean_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_SETWAY, 2'd3));
  c_maint_all_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_ALL, 2'd1));
  c_maint_all_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_ALL, 2'd2));
  c_maint_all_clean_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint(MSCOPE_ALL, 2'd3));

  // CAR entry and exits
  c_car_enter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_maint.car_enter);
  c_car_exit_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint.car_exit && i_maint.exit_mode == CAR_EXIT_KEEP);
  c_car_exit_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint.car_exit && i_maint.exit_mode == CAR_EXIT_FLUSH);
  c_car_exit_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint.car_exit && i_maint.exit_mode == CAR_EXIT_DISCARD);
  c_corner_car_keep_radios :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint.car_exit && i_maint.exit_mode == CAR_EXIT_KEEP &&
      !(&i_port_idle[RADIO_LAST:RADIO_FIRST]));

  // Memory port tables
  c_write_table_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &u_mem_port.table_valid);
  c_read_parked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |u_mem_port.u_rd.park_valid_r);
  c_mem_w_before_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_wvalid && i_m_wready && aw_open_r == '0 && !aw_take);

  // Reset in the middle of operations; the state sampled is the one before reset
  c_reset_init_walk :
  cover property (@(posedge i_clk) $fell(i_rst_n) && !(&i_init_done));
  c_reset_fill :
  cover property (@(posedge i_clk) $fell(i_rst_n) && reads_open_r != '0);
  c_reset_write_back :
  cover property (@(posedge i_clk) $fell(i_rst_n) && writes_open_r != '0);

  // Memory-ready falling with a request offered
  c_mem_ready_fall_ar :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_mem_ready) && |i_arvalid);
  c_mem_ready_fall_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_mem_ready) && |i_awvalid);
  c_mem_ready_fall_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_mem_ready) && |i_wvalid);

  c_corner_mask_one_way_32_misses :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) misses_open >= 32 && mask_shrunk_to_one(
      i_cfg.part_mask, $past(i_cfg.part_mask)
  ));

  // A partition mask that had more than one way and now has exactly one
  function automatic logic mask_shrunk_to_one(input way_mask_t [NUM_PARTS-1:0] after,
                                              input way_mask_t [NUM_PARTS-1:0] prior);
    for (int p = 0; p < NUM_PARTS; p++) begin
      if ($countones(after[p]) == 1 && $countones(prior[p]) > 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic maint(input maint_scope_e scope, input logic [1:0] op);
    return i_maint.maint_start && i_maint.cmd.scope == scope && i_maint.cmd.op == op;
  endfunction

endmodule

bind pt_llc pt_cover_top u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_cfg          (cfg),
  .i_mem_ready    (mem_ready),
  .i_arvalid      (i_s_arvalid),
  .i_awvalid      (i_s_awvalid),
  .i_wvalid       (i_s_wvalid),
  .i_port_idle    (ing_idle),
  .i_req_valid    (slc_req_valid),
  .i_init_done    (slc_init_done),
  .i_err_valid    (slc_err_valid),
  .i_err          (slc_err),
  .i_corrected    (slc_corrected),
  .i_mem_err_valid(mem_err_valid),
  .i_mem_err      (mem_err),
  .i_maint        (maint_req),
  .i_m_awvalid    (o_m_awvalid),
  .i_m_awready    (i_m_awready),
  .i_m_wvalid     (o_m_wvalid),
  .i_m_wready     (i_m_wready),
  .i_m_wlast      (o_m_wlast),
  .i_m_bvalid     (i_m_bvalid),
  .i_m_bready     (o_m_bready),
  .i_m_arvalid    (o_m_arvalid),
  .i_m_arready    (i_m_arready),
  .i_m_rvalid     (i_m_rvalid),
  .i_m_rready     (o_m_rready),
  .i_m_rlast      (i_m_rlast)
);
