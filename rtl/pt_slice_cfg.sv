// Slice configuration stage

module pt_slice_cfg
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,

  // Pins
  input slice_t i_slice_id,
  input cfg_t   i_cfg,
  input logic   i_mem_ready,
  input inj_t   i_inj,

  // Captured injection, for the data array's own register stage
  output inj_t o_data_inj,

  // Register stage: copies and the values formed from them
  output slice_t                      o_slice_id,
  output cfg_t                        o_cfg,
  output logic                        o_mem_ready,
  output way_mask_t [  NUM_PARTS-1:0] o_alloc_ways,
  output logic                        o_retain,
  output logic                        o_tag_inj_arm,
  output logic      [SLICE_TAG_W-1:0] o_tag_inj_flip
);

  // These registers follow their inputs in every cycle, in reset too, so they take no reset.
  // An injection armed during reset therefore reaches the first tag entry written after it.
  slice_t                      slice_id_in_r;
  cfg_t                        cfg_in_r;
  logic                        mem_ready_in_r;
  inj_t                        inj_in_r;
  slice_t                      slice_id_r;
  cfg_t                        cfg_r;
  logic                        mem_ready_r;
  way_mask_t [  NUM_PARTS-1:0] alloc_ways_r;
  logic                        retain_r;
  logic                        tag_inj_arm_r;
  logic      [SLICE_TAG_W-1:0] tag_inj_flip_r;

  // Capture the pins
  always_ff @(posedge i_clk) begin
    slice_id_in_r  <= i_slice_id;
    cfg_in_r       <= i_cfg;
    mem_ready_in_r <= i_mem_ready;
    inj_in_r       <= i_inj;
  end

  // Form every value the slice decides on in one register stage, so a change reaches all of
  // them in the same cycle
  always_ff @(posedge i_clk) begin
    slice_id_r    <= slice_id_in_r;
    cfg_r         <= cfg_in_r;
    mem_ready_r   <= mem_ready_in_r;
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
  assign o_retain       = retain_r;
  assign o_tag_inj_arm  = tag_inj_arm_r;
  assign o_tag_inj_flip = tag_inj_flip_r;

endmodule
