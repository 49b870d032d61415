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

  // Access phase
  output logic                  o_access,
  output logic                  o_read,
  output logic                  o_write,
  output logic                  o_write_en,
  output logic [APB_DATA_W-1:0] o_wdata,
  output logic                  o_strb_full,
  output logic                  o_mapped,

  // One-hot register selects
  output logic                   o_sel_id,
  output logic                   o_sel_version,
  output logic                   o_sel_ctrl,
  output logic                   o_sel_status,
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
  output logic                   o_sel_err_loc,
  output logic                   o_sel_err_addr_lo,
  output logic                   o_sel_err_addr_hi,
  output logic                   o_sel_err_count,
  output logic                   o_sel_err_inj,
  output logic                   o_sel_err_inj_bits,
  output logic [  NUM_PARTS-1:0] o_sel_cnt_occupancy,
  output logic [  NUM_PARTS-1:0] o_sel_cnt_misses,
  output logic [  NUM_PARTS-1:0] o_sel_cnt_hits,
  output logic                   o_sel_cnt_ret_inserts,
  output logic                   o_sel_cnt_ret_hits,
  output logic                   o_sel_cnt_clear
);

  // APB setup phase copies
  logic                    capture;
  logic [  APB_ADDR_W-1:0] paddr_r;
  logic [  APB_DATA_W-1:0] pwdata_r;
  logic [APB_DATA_W/8-1:0] pstrb_r;
  logic                    pstrb_full_r;
  logic                    write_r;

  // APB access phase
  logic                    access;
  logic                    write_access;

  // Capture the transfer in its setup phase and again in every waited access cycle. APB holds
  // the address and data through the access phase, so decoding the copies keeps the input delay
  // off the register enables. Wait states come only out of reset, when a setup phase may have
  // found the decode still in reset.
  assign capture = i_psel && !(i_penable && i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else if (capture) begin
      write_r <= i_pwrite;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      paddr_r      <= i_paddr;
      pwdata_r     <= i_pwdata;
      pstrb_r      <= i_pstrb;
      pstrb_full_r <= i_pstrb == '1;
    end
  end

  // Decode the access cycle that completes
  assign access        = i_psel && i_penable && i_ready;
  assign write_access  = access && write_r;
  assign o_access      = access;
  assign o_read        = !write_r;
  assign o_write       = write_r;
  assign o_write_en    = write_access && pstrb_full_r;
  assign o_wdata       = pwdata_r;
  assign o_strb_full   = pstrb_full_r;

  // Decode the address in the setup phase, so the access phase starts from one-hot flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sel_id              <= '0;
      o_sel_version         <= '0;
      o_sel_ctrl            <= '0;
      o_sel_status          <= '0;
      o_sel_sc_cfg          <= '0;
      o_sel_irq_status      <= '0;
      o_sel_irq_enable      <= '0;
      o_sel_car_ctrl        <= '0;
      o_sel_car_base_lo     <= '0;
      o_sel_car_base_hi     <= '0;
      o_sel_car_cmd         <= '0;
      o_sel_maint_cmd       <= '0;
      o_sel_maint_start_lo  <= '0;
      o_sel_maint_start_hi  <= '0;
      o_sel_maint_end_lo    <= '0;
      o_sel_maint_end_hi    <= '0;
      o_sel_maint_sel       <= '0;
      o_sel_err_status      <= '0;
      o_sel_err_loc         <= '0;
      o_sel_err_addr_lo     <= '0;
      o_sel_err_addr_hi     <= '0;
      o_sel_err_count       <= '0;
      o_sel_err_inj         <= '0;
      o_sel_err_inj_bits    <= '0;
      o_sel_cnt_ret_inserts <= '0;
      o_sel_cnt_ret_hits    <= '0;
      o_sel_cnt_clear       <= '0;
      o_sel_part_mask       <= '0;
      o_sel_cnt_occupancy   <= '0;
      o_sel_cnt_misses      <= '0;
      o_sel_cnt_hits        <= '0;
      o_sel_stash_base_lo   <= '0;
      o_sel_stash_base_hi   <= '0;
      o_sel_stash_cfg       <= '0;
    end else if (capture) begin
      o_sel_id              <= (i_paddr == REG_ID);
      o_sel_version         <= (i_paddr == REG_VERSION);
      o_sel_ctrl            <= (i_paddr == REG_CTRL);
      o_sel_status          <= (i_paddr == REG_STATUS);
      o_sel_sc_cfg          <= (i_paddr == REG_SC_CFG);
      o_sel_irq_status      <= (i_paddr == REG_IRQ_STATUS);
      o_sel_irq_enable      <= (i_paddr == REG_IRQ_ENABLE);
      o_sel_car_ctrl        <= (i_paddr == REG_CAR_CTRL);
      o_sel_car_base_lo     <= (i_paddr == REG_CAR_BASE_LO);
      o_sel_car_base_hi     <= (i_paddr == REG_CAR_BASE_HI);
      o_sel_car_cmd         <= (i_paddr == REG_CAR_CMD);
      o_sel_maint_cmd       <= (i_paddr == REG_MAINT_CMD);
      o_sel_maint_start_lo  <= (i_paddr == REG_MAINT_START_LO);
      o_sel_maint_start_hi  <= (i_paddr == REG_MAINT_START_HI);
      o_sel_maint_end_lo    <= (i_paddr == REG_MAINT_END_LO);
      o_sel_maint_end_hi    <= (i_paddr == REG_MAINT_END_HI);
      o_sel_maint_sel       <= (i_paddr == REG_MAINT_SEL);
      o_sel_err_status      <= (i_paddr == REG_ERR_STATUS);
      o_sel_err_loc         <= (i_paddr == REG_ERR_LOC);
      o_sel_err_addr_lo     <= (i_paddr == REG_ERR_ADDR_LO);
      o_sel_err_addr_hi     <= (i_paddr == REG_ERR_ADDR_HI);
      o_sel_err_count       <= (i_paddr == REG_ERR_COUNT);
      o_sel_err_inj         <= (i_paddr == REG_ERR_INJ);
      o_sel_err_inj_bits    <= (i_paddr == REG_ERR_INJ_BITS);
      o_sel_cnt_ret_inserts <= (i_paddr == REG_CNT_RET_INSERTS);
      o_sel_cnt_ret_hits    <= (i_paddr == REG_CNT_RET_HITS);
      o_sel_cnt_clear       <= (i_paddr == REG_CNT_CLEAR);
      for (int n = 0; n < NUM_PARTS; n++) begin
        o_sel_part_mask[n] <= (i_paddr == REG_PART_MASK0 + APB_ADDR_W'(PART_MASK_STRIDE * n));
        o_sel_cnt_occupancy[n] <= (i_paddr ==
            REG_CNT_BASE + APB_ADDR_W'(CNT_STRIDE * n + CNT_OCCUPANCY_OFFSET));
        o_sel_cnt_misses[n] <= (i_paddr ==
            REG_CNT_BASE + APB_ADDR_W'(CNT_STRIDE * n + CNT_MISSES_OFFSET));
        o_sel_cnt_hits[n] <= (i_paddr ==
            REG_CNT_BASE + APB_ADDR_W'(CNT_STRIDE * n + CNT_HITS_OFFSET));
      end
      for (int r = 0; r < STASH_PORTS; r++) begin
        o_sel_stash_base_lo[r] <= (i_paddr == REG_STASH0_BASE_LO + APB_ADDR_W'(STASH_STRIDE * r));
        o_sel_stash_base_hi[r] <= (i_paddr == REG_STASH0_BASE_HI + APB_ADDR_W'(STASH_STRIDE * r));
        o_sel_stash_cfg[r]     <= (i_paddr == REG_STASH0_CFG + APB_ADDR_W'(STASH_STRIDE * r));
      end
    end
  end

  assign o_mapped = o_sel_id || o_sel_version || o_sel_ctrl || o_sel_status || o_sel_sc_cfg ||
      o_sel_irq_status || o_sel_irq_enable || (|o_sel_part_mask) || o_sel_car_ctrl ||
      o_sel_car_base_lo || o_sel_car_base_hi || o_sel_car_cmd || o_sel_maint_cmd ||
      o_sel_maint_start_lo || o_sel_maint_start_hi || o_sel_maint_end_lo || o_sel_maint_end_hi ||
      o_sel_maint_sel || (|o_sel_stash_base_lo) || (|o_sel_stash_base_hi) || (|o_sel_stash_cfg) ||
      o_sel_err_status || o_sel_err_loc || o_sel_err_addr_lo || o_sel_err_addr_hi ||
      o_sel_err_count || o_sel_err_inj || o_sel_err_inj_bits || (|o_sel_cnt_occupancy) ||
      (|o_sel_cnt_misses) || (|o_sel_cnt_hits) || o_sel_cnt_ret_inserts || o_sel_cnt_ret_hits ||
      o_sel_cnt_clear;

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
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        o_sel_id,
        o_sel_version,
        o_sel_ctrl,
        o_sel_status,
        o_sel_sc_cfg,
        o_sel_irq_status,
        o_sel_irq_enable,
        o_sel_part_mask,
        o_sel_car_ctrl,
        o_sel_car_base_lo,
        o_sel_car_base_hi,
        o_sel_car_cmd,
        o_sel_maint_cmd,
        o_sel_maint_start_lo,
        o_sel_maint_start_hi,
        o_sel_maint_end_lo,
        o_sel_maint_end_hi,
        o_sel_maint_sel,
        o_sel_stash_base_lo,
        o_sel_stash_base_hi,
        o_sel_stash_cfg,
        o_sel_err_status,
        o_sel_err_loc,
        o_sel_err_addr_lo,
        o_sel_err_addr_hi,
        o_sel_err_count,
        o_sel_err_inj,
        o_sel_err_inj_bits,
        o_sel_cnt_occupancy,
        o_sel_cnt_misses,
        o_sel_cnt_hits,
        o_sel_cnt_ret_inserts,
        o_sel_cnt_ret_hits,
        o_sel_cnt_clear
      }
  ));
`endif

endmodule
