// Set state array

module pt_state_array
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // P1 read
  input logic i_read,
  input set_t i_rset,

  // P3 write
  input logic       i_write,
  input set_t       i_wset,
  input set_state_t i_wstate,

  // P2 result, including every write up to the P3 pass of the read cycle
  output set_state_t o_state
);

  localparam int unsigned STATE_W = $bits(set_state_t);

  logic       [STATE_W-1:0] ram_rdata;
  logic                     fwd_valid_r;
  set_state_t               fwd_state_r;

  pt_ram_1r1w #(
    .DEPTH(NUM_SETS),
    .WIDTH(STATE_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_re   (i_read),
    .i_raddr(i_rset),
    .o_rdata(ram_rdata),
    .i_we   (i_write),
    .i_waddr(i_wset),
    .i_wdata(i_wstate)
  );

  // Capture a write to the set being read, which the RAM does not return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= i_read && i_write && (i_wset == i_rset);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write) fwd_state_r <= i_wstate;
  end

  assign o_state = fwd_valid_r ? fwd_state_r : set_state_t'(ram_rdata);

endmodule
