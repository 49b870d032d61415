// Register decode miter for mutant M67

// The original and the mutated decode run side by side on the same APB inputs. The mutant
// also captures the bus while PSEL is low and in the access cycle that completes, so its
// copies differ from the original's between transfers. The register file gates every write
// enable and PSLVERR by the access, PRDATA is sampled by the requester only in an access cycle,
// and an APB access cycle follows a setup cycle or a waited access cycle, in both of which
// the two copies capture the same bus. The miter assumes that rule and asserts the strobes
// of the access in every cycle and every other output in every access cycle, with the
// invariant that a cycle in which the original captures leaves both copies equal.
module M67_miter
  import pt_pkg::*;
  import pt_regs_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_psel,
  input logic                    i_penable,
  input logic                    i_pwrite,
  input logic [  APB_ADDR_W-1:0] i_paddr,
  input logic [  APB_DATA_W-1:0] i_pwdata,
  input logic [APB_DATA_W/8-1:0] i_pstrb,
  input logic                    i_ready
);

  localparam int unsigned VIEW_W = APB_DATA_W + 4 + 27 + 4 * NUM_PARTS + 3 * STASH_PORTS +
      APB_ADDR_W + APB_DATA_W / 8;

  logic              started_r = 1'b0;
  logic              captured_r;
  logic              access;
  logic [VIEW_W-1:0] gold_view;
  logic [VIEW_W-1:0] gate_view;

  pt_regs_decode u_gold (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_psel   (i_psel),
    .i_penable(i_penable),
    .i_pwrite (i_pwrite),
    .i_paddr  (i_paddr),
    .i_pwdata (i_pwdata),
    .i_pstrb  (i_pstrb),
    .i_ready  (i_ready)
  );

  pt_regs_decode_mutant u_gate (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_psel   (i_psel),
    .i_penable(i_penable),
    .i_pwrite (i_pwrite),
    .i_paddr  (i_paddr),
    .i_pwdata (i_pwdata),
    .i_pstrb  (i_pstrb),
    .i_ready  (i_ready)
  );

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Note the cycles in which the original captures the bus
  always_ff @(posedge i_clk) begin
    captured_r <= i_psel && !(i_penable && i_ready);
  end

  // Keep the APB rule: an access cycle follows a setup or a waited access cycle
  always_comb begin
    if (started_r && i_psel && i_penable) assume (captured_r);
  end

  assign access = i_psel && i_penable && i_ready;

  // Gather the copies and the selects
  assign gold_view = {
    u_gold.o_read,
    u_gold.o_write,
    u_gold.o_wdata,
    u_gold.o_strb_full,
    u_gold.o_mapped,
    u_gold.o_sel_id,
    u_gold.o_sel_version,
    u_gold.o_sel_ctrl,
    u_gold.o_sel_status,
    u_gold.o_sel_sc_cfg,
    u_gold.o_sel_irq_status,
    u_gold.o_sel_irq_enable,
    u_gold.o_sel_part_mask,
    u_gold.o_sel_car_ctrl,
    u_gold.o_sel_car_base_lo,
    u_gold.o_sel_car_base_hi,
    u_gold.o_sel_car_cmd,
    u_gold.o_sel_maint_cmd,
    u_gold.o_sel_maint_start_lo,
    u_gold.o_sel_maint_start_hi,
    u_gold.o_sel_maint_end_lo,
    u_gold.o_sel_maint_end_hi,
    u_gold.o_sel_maint_sel,
    u_gold.o_sel_stash_base_lo,
    u_gold.o_sel_stash_base_hi,
    u_gold.o_sel_stash_cfg,
    u_gold.o_sel_err_status,
    u_gold.o_sel_err_loc,
    u_gold.o_sel_err_addr_lo,
    u_gold.o_sel_err_addr_hi,
    u_gold.o_sel_err_count,
    u_gold.o_sel_err_inj,
    u_gold.o_sel_err_inj_bits,
    u_gold.o_sel_cnt_occupancy,
    u_gold.o_sel_cnt_misses,
    u_gold.o_sel_cnt_hits,
    u_gold.o_sel_cnt_ret_inserts,
    u_gold.o_sel_cnt_ret_hits,
    u_gold.o_sel_cnt_clear,
    u_gold.paddr_r,
    u_gold.pstrb_r
  };

  assign gate_view = {
    u_gate.o_read,
    u_gate.o_write,
    u_gate.o_wdata,
    u_gate.o_strb_full,
    u_gate.o_mapped,
    u_gate.o_sel_id,
    u_gate.o_sel_version,
    u_gate.o_sel_ctrl,
    u_gate.o_sel_status,
    u_gate.o_sel_sc_cfg,
    u_gate.o_sel_irq_status,
    u_gate.o_sel_irq_enable,
    u_gate.o_sel_part_mask,
    u_gate.o_sel_car_ctrl,
    u_gate.o_sel_car_base_lo,
    u_gate.o_sel_car_base_hi,
    u_gate.o_sel_car_cmd,
    u_gate.o_sel_maint_cmd,
    u_gate.o_sel_maint_start_lo,
    u_gate.o_sel_maint_start_hi,
    u_gate.o_sel_maint_end_lo,
    u_gate.o_sel_maint_end_hi,
    u_gate.o_sel_maint_sel,
    u_gate.o_sel_stash_base_lo,
    u_gate.o_sel_stash_base_hi,
    u_gate.o_sel_stash_cfg,
    u_gate.o_sel_err_status,
    u_gate.o_sel_err_loc,
    u_gate.o_sel_err_addr_lo,
    u_gate.o_sel_err_addr_hi,
    u_gate.o_sel_err_count,
    u_gate.o_sel_err_inj,
    u_gate.o_sel_err_inj_bits,
    u_gate.o_sel_cnt_occupancy,
    u_gate.o_sel_cnt_misses,
    u_gate.o_sel_cnt_hits,
    u_gate.o_sel_cnt_ret_inserts,
    u_gate.o_sel_cnt_ret_hits,
    u_gate.o_sel_cnt_clear,
    u_gate.paddr_r,
    u_gate.pstrb_r
  };

  // Outputs
  a_strobes :
  assert property (@(posedge i_clk) !started_r ||
      (u_gold.o_access == u_gate.o_access && u_gold.o_write_en == u_gate.o_write_en));
  a_access :
  assert property (@(posedge i_clk) !started_r || !access || gold_view == gate_view);

  // Invariant
  a_captured :
  assert property (@(posedge i_clk) !started_r || !captured_r || gold_view == gate_view);

endmodule
