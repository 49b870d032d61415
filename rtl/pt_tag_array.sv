// Tag array

module pt_tag_array
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // P1 access: a read of every way, or a write of the ways in i_write_ways
  input logic       i_read,
  input way_mask_t  i_write_ways,
  input set_t       i_set,
  input slice_tag_t i_wentry,

  // P2 result, checked and corrected
  output tag_t      [NUM_WAYS-1:0] o_tag,
  output tag_meta_t [NUM_WAYS-1:0] o_meta,
  output way_mask_t                o_tag_err,
  output way_mask_t                o_meta_err,
  output logic [NUM_WAYS-1:0][SYNDROME_W-1:0] o_syndrome
);

  slice_tag_t [NUM_WAYS-1:0] rdata;

  // Way RAMs and their checkers
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    pt_ram_1p #(
      .DEPTH(NUM_SETS),
      .WIDTH(SLICE_TAG_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_read || i_write_ways[w]),
      .i_we   (i_write_ways[w]),
      .i_addr (i_set),
      .i_wdata(i_wentry),
      .o_rdata(rdata[w])
    );

    pt_tag_ecc u_ecc (
      .i_entry   (rdata[w]),
      .o_tag     (o_tag[w]),
      .o_meta    (o_meta[w]),
      .o_tag_err (o_tag_err[w]),
      .o_meta_err(o_meta_err[w]),
      .o_syndrome(o_syndrome[w])
    );
  end

`ifndef SYNTHESIS
  // Reads and writes are separate passes
  a_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && (i_write_ways != '0)));
`endif

endmodule
