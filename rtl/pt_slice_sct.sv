// Set-cooperation table of one slice: one row of pointer slots per set

module pt_slice_sct
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // P1 read
  input logic i_read,
  input set_t i_rset,

  // P3 write
  input logic     i_write,
  input set_t     i_wset,
  input sct_row_t i_wrow,

  // P2 result, including a write to the same row in the read cycle, and the RAM word alone
  output sct_row_t o_row,
  output sct_row_t o_ram_row
);

  localparam int unsigned ROW_W = $bits(sct_row_t);

  logic     [ROW_W-1:0] ram_rdata;
  logic                 fwd_valid_r;
  sct_row_t             fwd_row_r;

  pt_ram_1r1w #(
    .DEPTH(NUM_SETS),
    .WIDTH(ROW_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_re   (i_read),
    .i_raddr(i_rset),
    .o_rdata(ram_rdata),
    .i_we   (i_write),
    .i_waddr(i_wset),
    .i_wdata(i_wrow)
  );

  // Capture a write to the row being read, which the RAM does not return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= i_read && i_write && (i_wset == i_rset);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write) fwd_row_r <= i_wrow;
  end

  assign o_row     = fwd_valid_r ? fwd_row_r : sct_row_t'(ram_rdata);
  assign o_ram_row = sct_row_t'(ram_rdata);

`ifndef SYNTHESIS
  // Return a write to the row in its read cycle, and the RAM word otherwise
  a_fwd_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read && i_write && i_wset == i_rset |=> o_row == $past(
      i_wrow
  ));

  a_fwd_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read && !(i_write && i_wset == i_rset) |=> o_row === o_ram_row);
`endif

endmodule
