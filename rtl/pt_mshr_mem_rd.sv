// MSHR memory read issue

module pt_mshr_mem_rd
  import pt_pkg::*;
  import pt_mshr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Entries waiting to read, and their lines
  input logic       [NUM_MSHR-1:0] i_mrd_req,
  input logic       [NUM_MSHR-1:0] i_read_held,
  input line_addr_t [NUM_MSHR-1:0] i_addr,

  // Command register
  input logic                      i_cmd_alloc,
  input logic                      i_cmd_alloc_read,
  input logic                      i_cmd_probe_miss,
  input logic       [NUM_MSHR-1:0] i_cmd_sel,
  input mshr_idx_t                 i_cmd_idx,
  input line_addr_t                i_cmd_addr,

  // Reads taken from the entries, and the entry picked
  output logic [NUM_MSHR-1:0] o_mrd_taken,
  output logic [NUM_MSHR-1:0] o_pick_sel,

  // Memory reads, one a credit of the memory port's read queue
  output logic    o_mrd_valid,
  output mem_rd_t o_mrd,
  input  logic    i_mrd_credit,

  // Nothing on the wire and every credit home
  output logic o_idle
);

  localparam int unsigned CREDIT_W = $clog2(MRD_CREDITS + 1);

  logic       [NUM_MSHR-1:0] mrd_grant;
  mshr_idx_t                 mrd_grant_idx;
  logic                      mrd_any;
  logic                      mrd_load;
  logic       [NUM_MSHR-1:0] pick_sel_r;
  logic                      pick_live;
  mshr_idx_t                 pick_idx_r;
  logic                      pick_load;
  logic                      pick_to_mrd;
  logic                      bypass_want;
  logic                      bypass;
  line_addr_t                mrd_addr;
  logic                      mrd_valid_r;
  mem_rd_t                   mrd_r;
  logic                      credit_r;
  logic       [CREDIT_W-1:0] credits_r;

  // Issue memory reads in two stages: a round-robin pick of the waiting entries, then the
  // address. A picked read stays the entry's until it moves on, so a forward or a probe hit
  // can still cancel it. A read of the command register (an allocation, or a probe miss that
  // frees a held read) goes straight to the output when no picked read waits, so a miss is
  // not delayed by the pick. The read register drives the wire for one cycle, so it loads
  // whenever the memory port has room.
  assign mrd_load = credits_r != '0;
  assign pick_live = |(pick_sel_r & i_mrd_req);
  assign pick_to_mrd = mrd_load && pick_live;
  assign pick_load = !pick_live || pick_to_mrd;
  assign bypass_want = (i_cmd_alloc && i_cmd_alloc_read) ||
      (i_cmd_probe_miss && |(i_cmd_sel & i_read_held));
  assign bypass = mrd_load && !pick_live && bypass_want;

  pt_rr_arb #(
    .N(NUM_MSHR)
  ) u_mrd_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_mrd_req & ~pick_sel_r),
    .i_advance(pick_load),
    .o_grant  (mrd_grant),
    .o_any    (mrd_any)
  );

  assign o_mrd_taken   = (pick_to_mrd ? pick_sel_r : '0) | (bypass ? i_cmd_sel : '0);
  assign mrd_grant_idx = onehot_index(mrd_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_sel_r <= '0;
    end else if (pick_load) begin
      pick_sel_r <= mrd_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_load && mrd_any) pick_idx_r <= mrd_grant_idx;
  end

  always_comb begin
    mrd_addr = '0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (pick_sel_r[e]) mrd_addr |= i_addr[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrd_valid_r <= 1'b0;
      credit_r    <= 1'b0;
      credits_r   <= CREDIT_W'(MRD_CREDITS);
    end else begin
      mrd_valid_r <= pick_to_mrd || bypass;
      credit_r    <= i_mrd_credit;
      credits_r   <= credits_r + CREDIT_W'(credit_r) - CREDIT_W'(pick_to_mrd || bypass);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_to_mrd) begin
      mrd_r.idx  <= pick_idx_r;
      mrd_r.addr <= mrd_addr;
    end else if (bypass) begin
      mrd_r.idx  <= i_cmd_idx;
      mrd_r.addr <= i_cmd_addr;
    end
  end

  assign o_mrd_valid = mrd_valid_r;
  assign o_mrd       = mrd_r;
  assign o_pick_sel  = pick_sel_r;
  assign o_idle      = !mrd_valid_r && !credit_r && (credits_r == CREDIT_W'(MRD_CREDITS));

`ifndef SYNTHESIS
  // Credits: never sent without one, never more back than were sent
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(MRD_CREDITS));
  a_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r |-> credits_r != CREDIT_W'(MRD_CREDITS));
  a_credit_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_to_mrd || bypass |-> credits_r != '0);
  a_no_wire_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_mrd_valid);

  // A bypassed read belongs to an entry with no read waiting, and the pick holds one entry
  // at most
  a_bypass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass |-> !(|(i_cmd_sel & (i_mrd_req | pick_sel_r))));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick_sel_r
  ) && ((pick_sel_r == '0) || (pick_sel_r == index_onehot(
      pick_idx_r
  ))));
`endif

endmodule
