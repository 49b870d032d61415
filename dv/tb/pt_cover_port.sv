// Subordinate port cover points

module pt_cover_port
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_awvalid,
  input logic i_awready,
  input logic i_wvalid,
  input logic i_wready,
  input logic i_wlast,
  input logic i_bvalid,
  input logic i_bready,
  input logic i_arvalid,
  input logic i_arready,
  input logic i_rvalid,
  input logic i_rready,
  input logic i_rlast
);

  // Count write bursts whose AW was taken and whose last W beat was not, and the read and
  // write bursts without their last R beat or their B
  logic [7:0] open_aw_r;
  logic [7:0] reads_open_r;
  logic [7:0] writes_open_r;
  logic       aw_take;
  logic       wlast_take;

  assign aw_take    = i_awvalid && i_awready;
  assign wlast_take = i_wvalid && i_wready && i_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_aw_r     <= '0;
      reads_open_r  <= '0;
      writes_open_r <= '0;
    end else begin
      open_aw_r <= open_aw_r + 8'(aw_take) - 8'(wlast_take);
      reads_open_r  <= reads_open_r + 8'(i_arvalid && i_arready) - 8'(i_rvalid && i_rready && i_rlast);
      writes_open_r <= writes_open_r + 8'(aw_take) - 8'(i_bvalid && i_bready);
    end
  end

  c_rob_full_ar_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_rd.head_valid && u_rd.head_checked && !u_rd.head_fits && i_arvalid);
  c_port_32_reads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reads_open_r == 8'(MAX_RD_OUT));
  c_port_32_writes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) writes_open_r == 8'(MAX_WR_OUT));
  c_w_before_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && open_aw_r == '0 && !aw_take);
  c_wrap_write_line_twice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_wr.line_send && u_wr.cur_burst_r == AXI_BURST_WRAP &&
      u_wr.sent_cnt_r > LINES_W'(u_wr.cur_wrap_lines));

endmodule

bind pt_ingress pt_cover_port u_cover (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_awvalid(i_awvalid),
  .i_awready(o_awready),
  .i_wvalid (i_wvalid),
  .i_wready (o_wready),
  .i_wlast  (i_wlast),
  .i_bvalid (o_bvalid),
  .i_bready (i_bready),
  .i_arvalid(i_arvalid),
  .i_arready(o_arready),
  .i_rvalid (o_rvalid),
  .i_rready (i_rready),
  .i_rlast  (o_rlast)
);
