// Register address decode

module pt_regs_decode
  import pt_pkg::*;
  import pt_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // APB4
  input logic                    i_psel,
  input logic                    i_penable,
  input logic                    i_pwrite,
  input logic [  APB_ADDR_W-1:0] i_paddr,
  input logic [  APB_DATA_W-1:0] i_pwdata,
  input logic [APB_DATA_W/8-1:0] i_pstrb,
  input logic                    i_ready,

  // Setup phase and its address decode
  output logic     o_setup,
  output reg_sel_t o_setup_sel,

  // Access phase
  output logic                  o_access,
  output logic                  o_write_en,
  output logic [APB_DATA_W-1:0] o_wdata,
  output logic                  o_strb_full,
  output logic                  o_mapped,

  // One-hot register selects
  output logic                   o_sel_ctrl,
  output logic                   o_sel_sc_cfg,
  output logic                   o_sel_irq_status,
  output logic                   o_sel_irq_enable,
  output logic [  NUM_PARTS-1:0] o_sel_part_mask,
  output logic                   o_sel_car_ctrl,
  output logic                   o_sel_car_base_lo,
  output logic                   o_sel_car_base_hi,
  output logic                   o_sel_car_cmd,
  output logic                   o_sel_maint_cmd,
  output logic                   o_sel_maint_start_lo,
  output logic                   o_sel_maint_start_hi,
  output logic                   o_sel_maint_end_lo,
  output logic                   o_sel_maint_end_hi,
  output logic                   o_sel_maint_sel,
  output logic [STASH_PORTS-1:0] o_sel_stash_base_lo,
  output logic [STASH_PORTS-1:0] o_sel_stash_base_hi,
  output logic [STASH_PORTS-1:0] o_sel_stash_cfg,
  output logic                   o_sel_err_status,
  output logic                   o_sel_err_count,
  output logic                   o_sel_err_inj,
  output logic                   o_sel_err_inj_bits,
  output logic                   o_sel_cnt_clear
);

  // APB setup phase copies
  logic                        capture;
  logic     [  APB_ADDR_W-1:0] paddr_r;
  logic     [  APB_DATA_W-1:0] pwdata_r;
  logic     [APB_DATA_W/8-1:0] pstrb_r;
  logic                        pstrb_full_r;

  // APB access phase
  logic                        access;
  logic                        write_access;

  // Register selects
  reg_sel_t                    setup_sel;
  reg_sel_t                    sel_r;
  logic                        mapped_r;

  // Capture the transfer in its setup phase and again in every waited access cycle. APB holds
  // the address and data through the access phase, so decoding the copies keeps the input delay
  // off the register enables. Wait states come only out of reset, when a setup phase may have
  // found the decode still in reset.
  assign capture = i_psel && !(i_penable && i_ready);

  always_ff @(posedge i_clk) begin
    if (capture) begin
      paddr_r      <= i_paddr;
      pwdata_r     <= i_pwdata;
      pstrb_r      <= i_pstrb;
      pstrb_full_r <= i_pstrb == '1;
    end
  end

  // Decode the access cycle that completes
  assign access       = i_psel && i_penable && i_ready;
  assign write_access = access && i_pwrite;
  assign o_access     = access;
  assign o_write_en   = write_access && pstrb_full_r;
  assign o_wdata      = pwdata_r;
  assign o_strb_full  = pstrb_full_r;

  // Decode the address in the setup phase
  always_comb begin
    setup_sel                 = '0;
    setup_sel.id              = i_paddr == REG_ID;
    setup_sel.version         = i_paddr == REG_VERSION;
    setup_sel.ctrl            = i_paddr == REG_CTRL;
    setup_sel.status          = i_paddr == REG_STATUS;
    setup_sel.sc_cfg          = i_paddr == REG_SC_CFG;
    setup_sel.irq_status      = i_paddr == REG_IRQ_STATUS;
    setup_sel.irq_enable      = i_paddr == REG_IRQ_ENABLE;
    setup_sel.car_ctrl        = i_paddr == REG_CAR_CTRL;
    setup_sel.car_base_lo     = i_paddr == REG_CAR_BASE_LO;
    setup_sel.car_base_hi     = i_paddr == REG_CAR_BASE_HI;
    setup_sel.car_cmd         = i_paddr == REG_CAR_CMD;
    setup_sel.maint_cmd       = i_paddr == REG_MAINT_CMD;
    setup_sel.maint_start_lo  = i_paddr == REG_MAINT_START_LO;
    setup_sel.maint_start_hi  = i_paddr == REG_MAINT_START_HI;
    setup_sel.maint_end_lo    = i_paddr == REG_MAINT_END_LO;
    setup_sel.maint_end_hi    = i_paddr == REG_MAINT_END_HI;
    setup_sel.maint_sel       = i_paddr == REG_MAINT_SEL;
    setup_sel.err_status      = i_paddr == REG_ERR_STATUS;
    setup_sel.err_loc         = i_paddr == REG_ERR_LOC;
    setup_sel.err_addr_lo     = i_paddr == REG_ERR_ADDR_LO;
    setup_sel.err_addr_hi     = i_paddr == REG_ERR_ADDR_HI;
    setup_sel.err_count       = i_paddr == REG_ERR_COUNT;
    setup_sel.err_inj         = i_paddr == REG_ERR_INJ;
    setup_sel.err_inj_bits    = i_paddr == REG_ERR_INJ_BITS;
    setup_sel.cnt_ret_inserts = i_paddr == REG_CNT_RET_INSERTS;
    setup_sel.cnt_ret_hits    = i_paddr == REG_CNT_RET_HITS;
    setup_sel.cnt_clear       = i_paddr == REG_CNT_CLEAR;
    for (int n = 0; n < NUM_PARTS; n++) begin
      setup_sel.part_mask[n] = i_paddr == REG_PART_MASK0 + APB_ADDR_W'(PART_MASK_STRIDE * n);
      setup_sel.cnt_occupancy[n] = i_paddr ==
          REG_CNT_BASE + APB_ADDR_W'(CNT_STRIDE * n + CNT_OCCUPANCY_OFFSET);
      setup_sel.cnt_misses[n] = i_paddr ==
          REG_CNT_BASE + APB_ADDR_W'(CNT_STRIDE * n + CNT_MISSES_OFFSET);
      setup_sel.cnt_hits[n] = i_paddr ==
          REG_CNT_BASE + APB_ADDR_W'(CNT_STRIDE * n + CNT_HITS_OFFSET);
    end
    for (int r = 0; r < STASH_PORTS; r++) begin
      setup_sel.stash_base_lo[r] = i_paddr == REG_STASH0_BASE_LO + APB_ADDR_W'(STASH_STRIDE * r);
      setup_sel.stash_base_hi[r] = i_paddr == REG_STASH0_BASE_HI + APB_ADDR_W'(STASH_STRIDE * r);
      setup_sel.stash_cfg[r]     = i_paddr == REG_STASH0_CFG + APB_ADDR_W'(STASH_STRIDE * r);
    end
  end

  assign o_setup     = capture;
  assign o_setup_sel = setup_sel;

  // Register the selects, so the access phase starts from one-hot flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r    <= '0;
      mapped_r <= 1'b0;
    end else if (capture) begin
      sel_r    <= setup_sel;
      mapped_r <= |setup_sel;
    end
  end

  assign o_sel_ctrl           = sel_r.ctrl;
  assign o_sel_sc_cfg         = sel_r.sc_cfg;
  assign o_sel_irq_status     = sel_r.irq_status;
  assign o_sel_irq_enable     = sel_r.irq_enable;
  assign o_sel_part_mask      = sel_r.part_mask;
  assign o_sel_car_ctrl       = sel_r.car_ctrl;
  assign o_sel_car_base_lo    = sel_r.car_base_lo;
  assign o_sel_car_base_hi    = sel_r.car_base_hi;
  assign o_sel_car_cmd        = sel_r.car_cmd;
  assign o_sel_maint_cmd      = sel_r.maint_cmd;
  assign o_sel_maint_start_lo = sel_r.maint_start_lo;
  assign o_sel_maint_start_hi = sel_r.maint_start_hi;
  assign o_sel_maint_end_lo   = sel_r.maint_end_lo;
  assign o_sel_maint_end_hi   = sel_r.maint_end_hi;
  assign o_sel_maint_sel      = sel_r.maint_sel;
  assign o_sel_stash_base_lo  = sel_r.stash_base_lo;
  assign o_sel_stash_base_hi  = sel_r.stash_base_hi;
  assign o_sel_stash_cfg      = sel_r.stash_cfg;
  assign o_sel_err_status     = sel_r.err_status;
  assign o_sel_err_count      = sel_r.err_count;
  assign o_sel_err_inj        = sel_r.err_inj;
  assign o_sel_err_inj_bits   = sel_r.err_inj_bits;
  assign o_sel_cnt_clear      = sel_r.cnt_clear;
  assign o_mapped             = mapped_r;

`ifndef SYNTHESIS
  // APB handshake
  a_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(
      capture
  ) || $past(
      !i_rst_n
  ));

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && !$past(
      !i_rst_n
  ) |-> i_paddr == paddr_r && i_pwrite == $past(
      i_pwrite
  ) && (!i_pwrite || (i_pwdata == pwdata_r && i_pstrb == pstrb_r)));

  // Decode invariants
  a_setup_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(setup_sel));

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel_r));

  a_mapped_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mapped_r == |sel_r);
`endif

endmodule
