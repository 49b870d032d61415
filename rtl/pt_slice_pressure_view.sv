// Slice lookup pressure reads and their forwarding

module pt_slice_pressure_view
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Home set at P1, the pass's set and the SCT row's destinations from the RAM word at P2
  input set_t     i_p1_set,
  input set_t     i_p2_set,
  input sct_row_t i_p2_sct_ram,

  // Counter reads, the home set's value, and the update made at P3
  output set_t      [SCT_K:0] o_prs_set,
  input  pressure_t           i_src_prs,
  input  logic                i_upd_valid,
  input  set_t                i_upd_set,
  input  logic                i_upd_up,

  // Home pressure for the P3 register
  output pressure_t o_p2_src_p,

  // Pressures the pass in P3 registered, and the same after the updates since their read
  input  pressure_t             i_p3_src_p,
  input  pressure_t [SCT_K-1:0] i_p3_dest_p,
  output pressure_t             o_p3_src_p,
  output pressure_t [SCT_K-1:0] o_p3_dest_p
);

  logic                  p1_prs_hit;
  pressure_t             p2_src_p_r;
  logic                  p2_src_hit_r;
  logic      [  SCT_K:0] p2_prs_hit;
  logic      [  SCT_K:0] p3_prs_hit_r;
  logic      [SCT_K-1:0] p2_prev_hit;
  logic      [SCT_K-1:0] p3_prev_hit_r;
  logic                  pend_valid_r;
  set_t                  pend_set_r;
  pressure_t             pend_p_r;
  logic                  prev_valid_r;
  pressure_t             prev_p_r;

  // Read the home set's pressure at P1 and the destinations' at P2, as the counters hold
  // them. Each update from P3 is compared by set a stage ahead, and a later stage takes its
  // value, so the late update valid and direction reach no read path and the destination
  // reads end at a flop. The destinations come from the RAM word alone: a row written in
  // the read cycle is written by a pass two ahead, which the select interlock keeps off the
  // set of a select, and every other write to such a row only counts down.
  always_comb begin
    o_prs_set[0] = i_p1_set;
    for (int k = 0; k < SCT_K; k++) begin
      o_prs_set[k+1] = i_p2_sct_ram[k].dest;
    end
    p1_prs_hit    = i_upd_set == i_p1_set;
    p2_prs_hit[0] = i_upd_set == i_p2_set;
    for (int k = 0; k < SCT_K; k++) begin
      p2_prs_hit[k+1] = i_upd_set == o_prs_set[k+1];
      p2_prev_hit[k]  = pend_set_r == o_prs_set[k+1];
    end
  end

  always_ff @(posedge i_clk) begin
    p2_src_p_r <= pt_sc_pkg::pressure_follow(
        i_src_prs, i_p1_set, pend_valid_r, pend_set_r, pend_p_r
    );
    p2_src_hit_r <= p1_prs_hit;
    p3_prs_hit_r <= p2_prs_hit;
    p3_prev_hit_r <= p2_prev_hit;
  end

  assign o_p2_src_p = (p2_src_hit_r && pend_valid_r) ? pend_p_r : p2_src_p_r;

  // Show P3 with its pressures after the updates made at P3 since they were read: the one
  // pending now, and for the destinations the one before it
  always_comb begin
    o_p3_src_p  = i_p3_src_p;
    o_p3_dest_p = i_p3_dest_p;
    if (p3_prs_hit_r[0] && pend_valid_r) o_p3_src_p = pend_p_r;
    for (int k = 0; k < SCT_K; k++) begin
      if (p3_prs_hit_r[k+1] && pend_valid_r) begin
        o_p3_dest_p[k] = pend_p_r;
      end else if (p3_prev_hit_r[k] && prev_valid_r) begin
        o_p3_dest_p[k] = prev_p_r;
      end
    end
  end

  // Keep a copy of the pending update for these stages. The pass in P3 holds its own set's
  // current pressure, so the copy needs no counter read, and its flops drive only this
  // tracking, not every reader of the pressure array.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
      pend_set_r   <= '0;
      pend_p_r     <= '0;
      prev_valid_r <= 1'b0;
      prev_p_r     <= '0;
    end else begin
      pend_valid_r <= i_upd_valid;
      pend_set_r   <= i_upd_set;
      pend_p_r     <= pt_sc_pkg::pressure_step(o_p3_src_p, i_upd_up);
      prev_valid_r <= pend_valid_r;
      prev_p_r     <= pend_p_r;
    end
  end

`ifndef SYNTHESIS
  // The previous update is the one pending a cycle earlier
  a_prev_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> prev_valid_r == $past(pend_valid_r) &&
      (!prev_valid_r || prev_p_r == $past(pend_p_r)));

  // An update is counted from the pressure the pass in P3 shows
  a_pend_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |=> pend_p_r == pt_sc_pkg::pressure_step(
      $past(o_p3_src_p), $past(i_upd_up)
  ));
`endif

endmodule
