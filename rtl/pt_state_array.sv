// Set state array

module pt_state_array
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // P1 read
  input logic i_read,
  input set_t i_rset,

  // P3 write
  input logic       i_write,
  input set_t       i_wset,
  input slice_state_t i_wstate,

  // P2 result, including every write up to the P3 pass of the read cycle, and the RAM word
  // alone for readers that no such write can reach
  output slice_state_t o_state,
  output slice_state_t o_ram_state
);

  localparam int unsigned STATE_W = SLICE_STATE_W;
  localparam int unsigned NUM_SEGMENTS = 4;
  localparam int unsigned SEGMENT_W = $clog2(NUM_SEGMENTS);
  localparam int unsigned SEGMENT_SETS = NUM_SETS / NUM_SEGMENTS;
  localparam int unsigned SEGMENT_ADDR_W = SET_W - SEGMENT_W;

  logic       [   SEGMENT_W-1:0]              read_segment;
  logic       [   SEGMENT_W-1:0]              write_segment;
  logic       [NUM_SEGMENTS-1:0]              segment_read;
  logic       [NUM_SEGMENTS-1:0]              segment_sel_r;
  logic       [NUM_SEGMENTS-1:0][STATE_W-1:0] segment_rdata;
  logic       [     STATE_W-1:0]              ram_rdata;
  logic                                       fwd_valid_r;
  slice_state_t                                 fwd_state_r;

  // Split the sets into segments of one RAM each, so that the read select is a registered
  // one-hot word and the victim choice in P2 starts close to the RAM outputs
  assign read_segment  = i_rset[SET_W-1-:SEGMENT_W];
  assign write_segment = i_wset[SET_W-1-:SEGMENT_W];

  for (genvar g = 0; g < NUM_SEGMENTS; g++) begin : g_segment
    assign segment_read[g] = i_read && (read_segment == SEGMENT_W'(g));

    pt_ram_1r1w #(
      .DEPTH(SEGMENT_SETS),
      .WIDTH(STATE_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_re   (segment_read[g]),
      .i_raddr(i_rset[SEGMENT_ADDR_W-1:0]),
      .o_rdata(segment_rdata[g]),
      .i_we   (i_write && (write_segment == SEGMENT_W'(g))),
      .i_waddr(i_wset[SEGMENT_ADDR_W-1:0]),
      .i_wdata(i_wstate)
    );
  end

  // Select the segment that was read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_sel_r <= '0;
    end else if (i_read) begin
      segment_sel_r <= segment_read;
    end
  end

  always_comb begin
    ram_rdata = '0;
    for (int g = 0; g < NUM_SEGMENTS; g++) begin
      if (segment_sel_r[g]) ram_rdata |= segment_rdata[g];
    end
  end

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

  assign o_state     = fwd_valid_r ? fwd_state_r : slice_state_t'(ram_rdata);
  assign o_ram_state = slice_state_t'(ram_rdata);

`ifndef SYNTHESIS
  // One segment is read at a time
  a_segment_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(segment_sel_r));

  // Return a write to the set in its read cycle, and the RAM word otherwise
  a_fwd_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read && i_write && i_wset == i_rset |=> o_state == $past(
      i_wstate
  ));

  a_fwd_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read && !(i_write && i_wset == i_rset) |=> o_state === o_ram_state);
`endif

endmodule
