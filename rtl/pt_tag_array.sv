// Tag array

module pt_tag_array
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // P1 access: a read of every way, or a write of the ways in i_write_ways that takes place
  // only with i_write_go. Ways in i_line_ways store i_wentry with its record, the others an
  // invalid entry. The bits in i_flip are flipped in the entry of way i_flip_way alone.
  input logic                          i_read,
  input way_mask_t                     i_write_ways,
  input logic                          i_write_go,
  input set_t                          i_set,
  input way_mask_t                     i_line_ways,
  input slice_tag_t                    i_wentry,
  input tag_record_t                   i_wrecord,
  input logic        [SLICE_TAG_W-1:0] i_flip,
  input way_t                          i_flip_way,

  // Line a P2 lookup expects, registered at P1
  input tag_t i_expect_tag,
  input logic i_expect_parity,
  input set_t i_expect_src,

  // P2 result, checked and corrected, the ways that hold the expected line at home or
  // retained, and the retention records as written
  output way_mask_t                                  o_home_match,
  output way_mask_t                                  o_probe_match,
  output tag_t        [NUM_WAYS-1:0]                 o_tag,
  output tag_meta_t   [NUM_WAYS-1:0]                 o_meta,
  output way_mask_t                                  o_tag_err,
  output way_mask_t                                  o_meta_err,
  output logic        [NUM_WAYS-1:0][SYNDROME_W-1:0] o_syndrome,
  output tag_record_t [NUM_WAYS-1:0]                 o_record
);

  localparam int unsigned WORD_W = TAG_RECORD_W + SLICE_TAG_W;
  localparam slice_tag_t INVALID_ENTRY = tag_encode('0, '0);

  logic [NUM_WAYS-1:0][WORD_W-1:0] wdata;
  logic [NUM_WAYS-1:0][WORD_W-1:0] rdata;

  // Way RAMs and their checkers. The record sits above the entry in the same word, in
  // columns that the macro leaves unused. A skipped write still enables its way, as a read
  // whose data nobody takes, so that the late write decision reaches the write enable alone.
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    assign wdata[w] = i_line_ways[w] ?
        {i_wrecord, i_wentry ^ ((i_flip_way == way_t'(w)) ? i_flip : '0)} :
        {TAG_RECORD_W'(0), INVALID_ENTRY ^ ((i_flip_way == way_t'(w)) ? i_flip : '0)};

    pt_ram_1p #(
      .DEPTH(NUM_SETS),
      .WIDTH(WORD_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_read || i_write_ways[w]),
      .i_we   (i_write_ways[w] && i_write_go),
      .i_addr (i_set),
      .i_wdata(wdata[w]),
      .o_rdata(rdata[w])
    );

    assign o_record[w] = tag_record_t'(rdata[w][SLICE_TAG_W+:TAG_RECORD_W]);

    pt_tag_ecc u_ecc (
      .i_entry        (slice_tag_t'(rdata[w][SLICE_TAG_W-1:0])),
      .i_expect_tag   (i_expect_tag),
      .i_expect_parity(i_expect_parity),
      .i_expect_src   (i_expect_src),
      .o_home_match   (o_home_match[w]),
      .o_probe_match  (o_probe_match[w]),
      .o_tag          (o_tag[w]),
      .o_meta         (o_meta[w]),
      .o_tag_err      (o_tag_err[w]),
      .o_meta_err     (o_meta_err[w]),
      .o_syndrome     (o_syndrome[w])
    );
  end

`ifndef SYNTHESIS
  // Reads and writes are separate passes
  a_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && (i_write_ways != '0)));

  // The record repeats the retained bit and source of the entry it is stored with
  a_record_retained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write_ways != '0) |->
      (i_wentry.meta.retained == i_wrecord.retained && i_wentry.meta.src_set == i_wrecord.src_set));
`endif

endmodule
