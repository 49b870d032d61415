// Write tracker and B channel

module pt_wtrk
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Allocation at the start of a burst's W beats
  input  logic                      i_alloc_valid,
  input  logic         [S_ID_W-1:0] i_alloc_id,
  input  burst_lines_t              i_alloc_lines,
  input  logic                      i_alloc_err,
  output wtrk_idx_t                 o_alloc_idx,
  output logic                      o_full,

  // Last W beat of a burst taken
  input logic      i_wdone_valid,
  input wtrk_idx_t i_wdone_idx,

  // Line commits from the response crossbar
  input logic    i_wack_valid,
  // The port field has already routed the ack here
  // verilator lint_off UNUSEDSIGNAL
  input wr_ack_t i_wack,
  // verilator lint_on UNUSEDSIGNAL

  // B channel
  output logic              o_bvalid,
  input  logic              i_bready,
  output logic [S_ID_W-1:0] o_bid,
  output logic [       1:0] o_bresp,

  output logic o_idle
);

  typedef logic [WTRK_W:0] wtrk_ptr_t;

  wtrk_ptr_t                                  alloc_ptr_r;
  wtrk_ptr_t                                  head_ptr_r;
  logic         [WTRK_DEPTH-1:0][ S_ID_W-1:0] id_r;
  logic         [WTRK_DEPTH-1:0]              err_r;
  logic         [WTRK_DEPTH-1:0]              wdone_r;
  logic         [WTRK_DEPTH-1:0][LINES_W-1:0] left_r;
  logic                                       empty;
  wtrk_idx_t                                  head_idx;
  logic                                       head_done;
  logic                                       b_load;
  logic                                       bvalid_r;
  logic         [    S_ID_W-1:0]              bid_r;
  logic         [           1:0]              bresp_r;
  burst_lines_t                               ack_left;

  assign empty       = alloc_ptr_r == head_ptr_r;
  assign o_full      = alloc_ptr_r == {!head_ptr_r[WTRK_W], head_ptr_r[WTRK_W-1:0]};
  assign o_alloc_idx = alloc_ptr_r[WTRK_W-1:0];
  assign head_idx    = head_ptr_r[WTRK_W-1:0];

  // Entries in AW order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      head_ptr_r  <= '0;
    end else begin
      if (i_alloc_valid) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      if (b_load) begin
        head_ptr_r <= head_ptr_r + 1'b1;
      end
    end
  end

  // Count down the lines of each burst
  assign ack_left = left_r[i_wack.idx] - 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      id_r[o_alloc_idx]   <= i_alloc_id;
      left_r[o_alloc_idx] <= i_alloc_lines;
    end
    if (i_wack_valid) begin
      left_r[i_wack.idx] <= ack_left;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r   <= '0;
      wdone_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        err_r[o_alloc_idx]   <= i_alloc_err;
        wdone_r[o_alloc_idx] <= 1'b0;
      end
      if (i_wdone_valid) begin
        wdone_r[i_wdone_idx] <= 1'b1;
      end
      if (i_wack_valid && i_wack.err) begin
        err_r[i_wack.idx] <= 1'b1;
      end
    end
  end

  // Answer the oldest burst once every line is committed
  assign head_done = !empty && wdone_r[head_idx] && left_r[head_idx] == '0;
  assign b_load    = head_done && (!bvalid_r || i_bready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else if (!bvalid_r || i_bready) begin
      bvalid_r <= head_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      bid_r   <= id_r[head_idx];
      bresp_r <= err_r[head_idx] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign o_bvalid = bvalid_r;
  assign o_bid    = bid_r;
  assign o_bresp  = bresp_r;
  assign o_idle   = empty && !bvalid_r;

`ifndef SYNTHESIS
  wtrk_idx_t ack_offset;
  wtrk_idx_t wdone_offset;
  wtrk_ptr_t used;
  assign ack_offset   = i_wack.idx - head_idx;
  assign wdone_offset = i_wdone_idx - head_idx;
  assign used         = alloc_ptr_r - head_ptr_r;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !o_full);

  a_ack_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wack_valid |-> (WTRK_W + 1)'(ack_offset) < used && left_r[i_wack.idx] != '0);

  a_wdone_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wdone_valid |-> (WTRK_W + 1)'(wdone_offset) < used && !wdone_r[i_wdone_idx]);

  a_no_alloc_ack_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && i_wack_valid |-> i_wack.idx != o_alloc_idx);

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ));
`endif

endmodule
