// Event counters

module pt_counters
  import pt_pkg::*;
  import pt_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Events of every slice, and CNT_CLEAR
  input slice_evt_t [MAX_SLICES-1:0] i_evt,
  input logic                        i_clear,

  output logic [NUM_PARTS-1:0][OCC_W-1:0] o_occupancy,
  output logic [NUM_PARTS-1:0][CNT_W-1:0] o_misses,
  output logic [NUM_PARTS-1:0][CNT_W-1:0] o_hits,
  output logic [    CNT_W-1:0]            o_ret_inserts,
  output logic [    CNT_W-1:0]            o_ret_hits
);

  typedef logic [EVT_INC_W-1:0] evt_inc_t;

  slice_evt_t [MAX_SLICES-1:0]            evt_r;
  logic                                   clear_r;

  evt_inc_t   [ NUM_PARTS-1:0]            hit_inc;
  evt_inc_t   [ NUM_PARTS-1:0]            miss_inc;
  evt_inc_t   [ NUM_PARTS-1:0]            occ_up;
  evt_inc_t   [ NUM_PARTS-1:0]            occ_down;
  evt_inc_t                               ret_insert_inc;
  evt_inc_t                               ret_hit_inc;

  evt_inc_t   [ NUM_PARTS-1:0]            hit_inc_r;
  evt_inc_t   [ NUM_PARTS-1:0]            miss_inc_r;
  evt_inc_t   [ NUM_PARTS-1:0]            occ_up_r;
  evt_inc_t   [ NUM_PARTS-1:0]            occ_down_r;
  evt_inc_t                               ret_insert_inc_r;
  evt_inc_t                               ret_hit_inc_r;

  logic       [ NUM_PARTS-1:0][OCC_W-1:0] occupancy_r;
  logic       [ NUM_PARTS-1:0][CNT_W-1:0] misses_r;
  logic       [ NUM_PARTS-1:0][CNT_W-1:0] hits_r;
  logic       [     CNT_W-1:0]            ret_inserts_r;
  logic       [     CNT_W-1:0]            ret_hits_r;

  // Each event counter adds to its low half, and its carry selects the high half plus one,
  // which a register holds ready, so no carry runs through all the bits. The count is exact
  // in every cycle.
  localparam int unsigned NUM_CNT = 2 * NUM_PARTS + 2;
  localparam int unsigned LO_W = CNT_W / 2;
  localparam int unsigned HI_W = CNT_W - LO_W;

  typedef logic [LO_W-1:0] cnt_lo_t;
  typedef logic [HI_W-1:0] cnt_hi_t;

  evt_inc_t [NUM_CNT-1:0] cnt_inc;
  cnt_lo_t  [NUM_CNT-1:0] cnt_lo_r;
  cnt_hi_t  [NUM_CNT-1:0] cnt_hi_r;
  cnt_hi_t  [NUM_CNT-1:0] cnt_hi_up_r;
  logic     [NUM_CNT-1:0] cnt_carry;
  cnt_lo_t  [NUM_CNT-1:0] cnt_lo_sum;

  // Capture the events where they arrive, straight from the slices' wires, and register the
  // clear. The APB access arrives late and the clear reaches every counter flop, so the counters
  // take it a cycle later. While it is pending they read zero and drop the events captured in
  // that cycle, which leaves every count as an immediate clear would.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r   <= '0;
      clear_r <= 1'b0;
    end else begin
      evt_r   <= i_evt;
      clear_r <= i_clear;
    end
  end

  // Count the events of each partition in the cycle
  always_comb begin
    ret_insert_inc = '0;
    ret_hit_inc    = '0;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      hit_inc[p]  = '0;
      miss_inc[p] = '0;
      occ_up[p]   = '0;
      occ_down[p] = '0;
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        hit_inc[p] = hit_inc[p] + evt_inc_t'(evt_r[s].hit && (evt_r[s].access_part == part_t'(p)));
        miss_inc[p] = miss_inc[p] +
            evt_inc_t'(evt_r[s].miss && (evt_r[s].access_part == part_t'(p)));
        occ_up[p] = occ_up[p] + evt_inc_t'(evt_r[s].occ_inc && (evt_r[s].inc_part == part_t'(p)));
        occ_down[p] = occ_down[p] +
            evt_inc_t'(evt_r[s].occ_dec && (evt_r[s].dec_part == part_t'(p)));
      end
    end
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      ret_insert_inc = ret_insert_inc + evt_inc_t'(evt_r[s].ret_insert);
      ret_hit_inc    = ret_hit_inc + evt_inc_t'(evt_r[s].ret_hit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_inc_r        <= '0;
      miss_inc_r       <= '0;
      occ_up_r         <= '0;
      occ_down_r       <= '0;
      ret_insert_inc_r <= '0;
      ret_hit_inc_r    <= '0;
    end else begin
      hit_inc_r        <= clear_r ? '0 : hit_inc;
      miss_inc_r       <= clear_r ? '0 : miss_inc;
      occ_up_r         <= occ_up;
      occ_down_r       <= occ_down;
      ret_insert_inc_r <= clear_r ? '0 : ret_insert_inc;
      ret_hit_inc_r    <= clear_r ? '0 : ret_hit_inc;
    end
  end

  // Occupancy follows every install and removal, and no write clears it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        occupancy_r[p] <= occupancy_r[p] + OCC_W'(occ_up_r[p]) - OCC_W'(occ_down_r[p]);
      end
    end
  end

  // Event counters wrap. CNT_CLEAR also drops the events still on their way.
  // Counters: misses by partition, hits by partition, retention inserts and retention hits
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      cnt_inc[p]           = miss_inc_r[p];
      cnt_inc[NUM_PARTS+p] = hit_inc_r[p];
    end
    cnt_inc[2*NUM_PARTS]   = ret_insert_inc_r;
    cnt_inc[2*NUM_PARTS+1] = ret_hit_inc_r;
    for (int unsigned c = 0; c < NUM_CNT; c++) begin
      {cnt_carry[c], cnt_lo_sum[c]} = (LO_W + 1)'(cnt_lo_r[c]) + (LO_W + 1)'(cnt_inc[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      cnt_lo_r    <= '0;
      cnt_hi_r    <= '0;
      cnt_hi_up_r <= {NUM_CNT{HI_W'(1)}};
    end else begin
      for (int unsigned c = 0; c < NUM_CNT; c++) begin
        cnt_lo_r[c] <= cnt_lo_sum[c];
        if (cnt_carry[c]) begin
          cnt_hi_r[c]    <= cnt_hi_up_r[c];
          cnt_hi_up_r[c] <= cnt_hi_up_r[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      misses_r[p] = {cnt_hi_r[p], cnt_lo_r[p]};
      hits_r[p]   = {cnt_hi_r[NUM_PARTS+p], cnt_lo_r[NUM_PARTS+p]};
    end
    ret_inserts_r = {cnt_hi_r[2*NUM_PARTS], cnt_lo_r[2*NUM_PARTS]};
    ret_hits_r    = {cnt_hi_r[2*NUM_PARTS+1], cnt_lo_r[2*NUM_PARTS+1]};
  end

  assign o_occupancy   = occupancy_r;
  assign o_misses      = clear_r ? '0 : misses_r;
  assign o_hits        = clear_r ? '0 : hits_r;
  assign o_ret_inserts = clear_r ? '0 : ret_inserts_r;
  assign o_ret_hits    = clear_r ? '0 : ret_hits_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic [OCC_W+2:0] occupancy_total;

  always_comb begin
    occupancy_total = '0;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      occupancy_total = occupancy_total + (OCC_W + 3)'(occupancy_r[p]);
    end
  end

  // A hit and a miss are never reported for one access
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_check
    a_hit_or_miss :
    assert property (!(i_evt[s].hit && i_evt[s].miss));
  end

  // Occupancy never removes a line it did not count, and never exceeds the capacity
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_occupancy
    a_no_underflow :
    assert property ((OCC_W + 1)'(occupancy_r[p]) + (OCC_W + 1)'(occ_up_r[p]) >=
        (OCC_W + 1)'(occ_down_r[p]));
  end

  a_within_capacity :
  assert property (occupancy_total <= (OCC_W + 3)'(OCC_MAX));

  // Counters change only by their events. The step is checked only after a cycle out of reset,
  // because a reset of one cycle leaves $past with the values from before it.
  a_ret_inserts_step :
  assert property ($past(
      i_rst_n
  ) && !$past(
      clear_r
  ) |-> ret_inserts_r == $past(
      ret_inserts_r
  ) + CNT_W'($past(
      ret_insert_inc_r
  )));

  // The high half plus one stands ready for the carry of every counter
  for (genvar c = 0; c < NUM_CNT; c++) begin : g_counter
    a_hi_up_ready :
    assert property (cnt_hi_up_r[c] == cnt_hi_r[c] + 1'b1);
  end

  a_misses_step :
  assert property ($past(
      i_rst_n
  ) && !$past(
      clear_r
  ) |-> misses_r[0] == $past(
      misses_r[0]
  ) + CNT_W'($past(
      miss_inc_r[0]
  )));

  a_cleared :
  assert property ($past(
      i_clear
  ) |-> (o_misses == '0) && (o_hits == '0) && (o_ret_inserts == '0) && (o_ret_hits == '0));

  // The registered clear leaves the counters and the sums on their way at zero
  a_clear_taken :
  assert property (clear_r |=> (misses_r == '0) && (hits_r == '0) && (ret_inserts_r == '0) &&
      (ret_hits_r == '0) && (miss_inc_r == '0) && (hit_inc_r == '0) && (ret_insert_inc_r == '0) &&
      (ret_hit_inc_r == '0));
`endif

endmodule
