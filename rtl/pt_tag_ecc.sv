// Tag entry check and correction

module pt_tag_ecc
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input  slice_tag_t                  i_entry,
  // Tag, tag parity and source set that a lookup expects, formed a stage earlier
  input  tag_t                        i_expect_tag,
  input  logic                        i_expect_parity,
  input  set_t                        i_expect_src,
  // The entry holds the expected line, checked and corrected: a home line, or a retained line
  // of the expected source
  output logic                        o_home_match,
  output logic                        o_probe_match,
  output tag_t                        o_tag,
  output tag_meta_t                   o_meta,
  output logic                        o_tag_err,
  output logic                        o_meta_err,
  // Bit 0 the tag parity mismatch, bits 5:1 the Hamming syndrome of the meta code and bit 6
  // its overall parity mismatch, as stored in meta_ecc[4:0] and meta_ecc[5]
  output logic       [SYNDROME_W-1:0] o_syndrome
);

  logic      [  TAG_META_W-1:0] stored_meta;
  logic      [  TAG_META_W-1:0] fixed_meta;
  logic      [META_CHECK_W-1:0] syndrome;
  logic                         overall;
  logic                         check_bit_hit;
  logic                         data_bit_hit;
  logic      [  TAG_META_W-1:0] flip_bits;
  // The partition is not matched
  /* verilator lint_off UNUSEDSIGNAL */
  tag_meta_t                    flip;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         tag_match;
  logic                         multi_bit;
  logic                         clean;
  logic                         odd_valid;
  logic                         odd_retained;
  logic                         home_odd;
  logic                         home_even;
  logic                         probe_odd;
  logic                         probe_even;

  assign stored_meta = i_entry.meta;
  assign o_tag       = i_entry.tag;

  // Check tag parity
  assign o_tag_err   = ^{i_entry.tag, i_entry.tag_parity};

  // Compute syndrome and overall parity
  assign syndrome    = meta_check(i_entry.meta) ^ i_entry.meta_ecc[META_CHECK_W-1:0];
  assign overall     = ^{i_entry.meta, i_entry.meta_ecc};

  // Flip the meta bit the syndrome points at
  always_comb begin
    fixed_meta   = stored_meta;
    data_bit_hit = 1'b0;
    for (int i = 0; i < TAG_META_W; i++) begin
      if (syndrome == META_POS[i]) begin
        fixed_meta[i] = ~stored_meta[i];
        data_bit_hit  = 1'b1;
      end
    end
  end

  // Match a check bit's position with plain compares, because a population count is built
  // from adders and sits on the hit path
  always_comb begin
    check_bit_hit = 1'b0;
    for (int j = 0; j < META_CHECK_W; j++) begin
      if (syndrome == META_CHECK_W'(1 << j)) check_bit_hit = 1'b1;
    end
  end

  assign o_syndrome = SYNDROME_W'({overall, syndrome, o_tag_err});

  // Classify: a single error has odd overall parity, a double error even parity with a
  // nonzero syndrome. A syndrome outside the code is a multi-bit error.
  always_comb begin
    o_meta     = stored_meta;
    o_meta_err = 1'b0;
    if (overall) begin
      if (data_bit_hit) begin
        o_meta = fixed_meta;
      end else if (!check_bit_hit && syndrome != '0) begin
        o_meta_err = 1'b1;
      end
    end else if (syndrome != '0) begin
      o_meta_err = 1'b1;
    end
  end

  // Match the expected line beside the check, not behind it. Tag and parity are compared
  // together, which fails exactly where the tag matches and its parity does not. The meta
  // fields are taken with the flip the syndrome points at, and the overall parity, the
  // slowest term, picks last between the single-error and the clean case. Every syndrome up
  // to the highest meta position is a position of the code or zero, so only those past it
  // are errors with odd parity.
  always_comb begin
    for (int i = 0; i < TAG_META_W; i++) flip_bits[i] = syndrome == META_POS[i];
  end

  assign flip = tag_meta_t'(flip_bits);
  assign tag_match = {i_entry.tag, i_entry.tag_parity} == {i_expect_tag, i_expect_parity};
  assign multi_bit = syndrome > META_POS[TAG_META_W-1];
  assign clean = syndrome == '0;
  assign odd_valid = i_entry.meta.valid ^ flip.valid;
  assign odd_retained = i_entry.meta.retained ^ flip.retained;

  assign home_odd = tag_match && !multi_bit && odd_valid && !odd_retained;
  assign home_even = tag_match && clean && i_entry.meta.valid && !i_entry.meta.retained;
  assign probe_odd  = tag_match && !multi_bit && odd_valid && odd_retained &&
      ((i_entry.meta.src_set ^ i_expect_src) == flip.src_set);
  assign probe_even = tag_match && clean && i_entry.meta.valid && i_entry.meta.retained &&
      (i_entry.meta.src_set == i_expect_src);

  assign o_home_match = overall ? home_odd : home_even;
  assign o_probe_match = overall ? probe_odd : probe_even;

endmodule
