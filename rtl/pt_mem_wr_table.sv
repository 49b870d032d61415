// Outstanding-write table

module pt_mem_wr_table
  import pt_pkg::*;
#(
  parameter int unsigned DEPTH  = 32,
  parameter int unsigned SLOT_W = $clog2(DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Entry at hand-off
  input  logic                    i_alloc,
  input  line_addr_t              i_alloc_addr,
  output logic                    o_free_avail,
  output logic       [SLOT_W-1:0] o_free_slot,

  // Release at B
  input logic              i_release,
  input logic [SLOT_W-1:0] i_release_slot,

  // Contents for the lookups
  output logic       [DEPTH-1:0] o_valid,
  output line_addr_t [DEPTH-1:0] o_addr,
  output logic                   o_empty
);

  logic       [ DEPTH-1:0] valid_r;
  logic       [ DEPTH-1:0] valid_nxt;
  line_addr_t [ DEPTH-1:0] addr_r;
  logic                    free_avail_r;
  logic       [SLOT_W-1:0] free_slot_r;
  logic                    free_avail_nxt;
  logic       [SLOT_W-1:0] free_slot_nxt;
  logic       [ DEPTH-1:0] first_free;
  logic       [ DEPTH-1:0] second_free;
  logic       [ DEPTH-1:0] first_onehot;
  logic       [ DEPTH-1:0] second_onehot;
  logic                    first_avail;
  logic       [SLOT_W-1:0] first_slot;
  logic                    second_avail;
  logic       [SLOT_W-1:0] second_slot;
  logic       [ DEPTH-1:0] first_prefix   [SLOT_W+1];
  logic       [ DEPTH-1:0] second_prefix  [SLOT_W+1];

  // Update occupancy
  always_comb begin
    valid_nxt = valid_r;
    if (i_release) begin
      valid_nxt[i_release_slot] = 1'b0;
    end
    if (i_alloc) begin
      valid_nxt[free_slot_r] = 1'b1;
    end
  end

  // Find the next free slot one cycle ahead
  // The search reads only registered state, so that the allocate strobe picks
  // between two ready answers. A slot released this cycle is seen next cycle.
  // Both searches OR every lower slot in log2(DEPTH) levels.
  assign first_free       = ~valid_r;
  assign second_free      = ~valid_r & ~({{(DEPTH - 1) {1'b0}}, 1'b1} << free_slot_r);

  assign first_prefix[0]  = first_free;
  assign second_prefix[0] = second_free;
  for (genvar level = 0; level < SLOT_W; level++) begin : g_prefix
    assign first_prefix[level+1]  = first_prefix[level] | (first_prefix[level] << (1 << level));
    assign second_prefix[level+1] = second_prefix[level] | (second_prefix[level] << (1 << level));
  end

  assign first_onehot  = first_free & ~(first_prefix[SLOT_W] << 1);
  assign second_onehot = second_free & ~(second_prefix[SLOT_W] << 1);
  assign first_avail   = first_prefix[SLOT_W][DEPTH-1];
  assign second_avail  = second_prefix[SLOT_W][DEPTH-1];

  always_comb begin
    first_slot  = '0;
    second_slot = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (first_onehot[slot]) first_slot |= SLOT_W'(slot);
      if (second_onehot[slot]) second_slot |= SLOT_W'(slot);
    end
    free_avail_nxt = i_alloc ? second_avail : first_avail;
    free_slot_nxt  = i_alloc ? second_slot : first_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      free_avail_r <= 1'b1;
      free_slot_r  <= '0;
    end else begin
      valid_r      <= valid_nxt;
      free_avail_r <= free_avail_nxt;
      free_slot_r  <= free_slot_nxt;
    end
  end

  // Write the next free slot's address every cycle, so the allocate strobe only sets its
  // valid bit. A free slot's address is never looked at.
  always_ff @(posedge i_clk) begin
    if (free_avail_r) begin
      addr_r[free_slot_r] <= i_alloc_addr;
    end
  end

  assign o_free_avail = free_avail_r;
  assign o_free_slot  = free_slot_r;
  assign o_valid      = valid_r;
  assign o_addr       = addr_r;
  assign o_empty      = valid_r == '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  int unsigned free_slots;

  assign free_slots = $countones(~valid_r);

  // Allocation and release
  a_alloc_free_slot :
  assert property (i_alloc |-> free_avail_r && !valid_r[free_slot_r]);

  a_release_valid_slot :
  assert property (i_release |-> valid_r[i_release_slot]);

  a_free_slot_is_free :
  assert property (free_avail_r |-> !valid_r[free_slot_r]);

  // The search lags a release by one cycle
  a_no_free_only_when_nearly_full :
  assert property (!free_avail_r |-> free_slots <= 1);
`endif

endmodule
