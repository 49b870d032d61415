// Slice configuration stage

module pt_slice_cfg
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  // Reset, for the checks only: the registers below take none
  input logic i_rst_n,

  // Pins
  input slice_t i_slice_id,
  input cfg_t   i_cfg,
  input logic   i_mem_ready,
  input inj_t   i_inj,

  // Captured injection, for the data array's own register stage
  output inj_t o_data_inj,

  // Register stage: copies and the values formed from them
  output slice_t                       o_slice_id,
  output cfg_t                         o_cfg,
  output logic                         o_mem_ready,
  output way_mask_t  [  NUM_PARTS-1:0] o_alloc_ways,
  output line_addr_t                   o_car_end,
  output logic                         o_retain,
  output logic                         o_tag_inj_arm,
  output logic       [SLICE_TAG_W-1:0] o_tag_inj_flip
);

  // The window's size in lines is a multiple of one way of one slice (NUM_SETS lines) and at
  // most NUM_WAYS x MAX_SLICES of them, so it has bits only in this field
  localparam int unsigned SIZE_LSB = SET_W;
  localparam int unsigned SIZE_W = WAY_W + SLICE_W + 1;
  localparam int unsigned END_HI_LSB = SIZE_LSB + SIZE_W;
  localparam int unsigned END_HI_W = LINE_ADDR_W - END_HI_LSB;

  // These registers follow their inputs in every cycle, in reset too, so they take no reset.
  // An injection armed during reset therefore reaches the first tag entry written after it.
  slice_t                       slice_id_in_r;
  cfg_t                         cfg_in_r;
  logic                         mem_ready_in_r;
  inj_t                         inj_in_r;
  slice_t                       slice_id_r;
  cfg_t                         cfg_r;
  logic                         mem_ready_r;
  way_mask_t  [  NUM_PARTS-1:0] alloc_ways_r;
  line_addr_t                   car_end_r;
  logic                         retain_r;
  logic                         tag_inj_arm_r;
  logic       [SLICE_TAG_W-1:0] tag_inj_flip_r;
  line_addr_t                   base_line;
  line_addr_t                   size_line;
  logic       [       SIZE_W:0] end_mid;
  logic       [   END_HI_W-1:0] end_hi_step;
  line_addr_t                   car_end;

  // Capture the pins
  always_ff @(posedge i_clk) begin
    slice_id_in_r  <= i_slice_id;
    cfg_in_r       <= i_cfg;
    mem_ready_in_r <= i_mem_ready;
    inj_in_r       <= i_inj;
  end

  // Form the window's end from the size's field alone, with the upper bits of the base
  // stepped in parallel and picked by the field's carry, because a plain add ripples through
  // all 34 bits and takes the whole cycle
  assign base_line = addr_line(cfg_in_r.car_base);
  assign size_line = addr_line(cfg_in_r.car_size);
  assign end_mid = {1'b0, base_line[SIZE_LSB+:SIZE_W]} + {1'b0, size_line[SIZE_LSB+:SIZE_W]};
  assign end_hi_step = base_line[LINE_ADDR_W-1:END_HI_LSB] + 1'b1;
  assign car_end = {
    end_mid[SIZE_W] ? end_hi_step : base_line[LINE_ADDR_W-1:END_HI_LSB],
    end_mid[SIZE_W-1:0],
    base_line[SIZE_LSB-1:0]
  };

  // Form every value the slice decides on in one register stage, so a change reaches all of
  // them in the same cycle
  always_ff @(posedge i_clk) begin
    slice_id_r    <= slice_id_in_r;
    cfg_r         <= cfg_in_r;
    mem_ready_r   <= mem_ready_in_r;
    car_end_r     <= car_end;
    retain_r      <= cfg_in_r.ret_enable && !cfg_in_r.noretain;
    tag_inj_arm_r <= inj_in_r.arm && inj_in_r.tag;
    for (int p = 0; p < NUM_PARTS; p++) begin
      alloc_ways_r[p] <= alloc_ways(cfg_in_r.part_mask[p], cfg_in_r.lock_mask);
    end
    for (int b = 0; b < SLICE_TAG_W; b++) begin
      tag_inj_flip_r[b] <= (inj_in_r.bit_a == 9'(b)) ||
          (inj_in_r.two_bits && inj_in_r.bit_b == 9'(b));
    end
  end

  assign o_data_inj     = inj_in_r;
  assign o_slice_id     = slice_id_r;
  assign o_cfg          = cfg_r;
  assign o_mem_ready    = mem_ready_r;
  assign o_alloc_ways   = alloc_ways_r;
  assign o_car_end      = car_end_r;
  assign o_retain       = retain_r;
  assign o_tag_inj_arm  = tag_inj_arm_r;
  assign o_tag_inj_flip = tag_inj_flip_r;

`ifndef SYNTHESIS
  // The window's end is the sum of base and size. The copies take no reset, so they hold the
  // register file's reset values only a few edges after the reset; check from then on.
  line_addr_t end_sum;
  logic [1:0] settle_r;

  assign end_sum = base_line + size_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != '1) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  a_car_size_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settle_r == '1 && !$isunknown(cfg_in_r) |->
      (size_line & ~(LINE_ADDR_W'({SIZE_W{1'b1}}) << SIZE_LSB)) == '0);

  a_car_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settle_r == '1 && !$isunknown(cfg_in_r) |-> car_end == end_sum);
`endif

endmodule
