// Tag entry check and correction

module pt_tag_ecc
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input  slice_tag_t i_entry,
  output tag_t       o_tag,
  output tag_meta_t  o_meta,
  output logic       o_tag_err,
  output logic       o_meta_err,
  // Bit 0 the tag parity mismatch, bits 5:1 the Hamming syndrome of the meta code and bit 6
  // its overall parity mismatch, as stored in meta_ecc[4:0] and meta_ecc[5]
  output logic [SYNDROME_W-1:0] o_syndrome
);

  logic [  TAG_META_W-1:0] stored_meta;
  logic [  TAG_META_W-1:0] fixed_meta;
  logic [META_CHECK_W-1:0] syndrome;
  logic                    overall;
  logic                    check_bit_hit;
  logic                    data_bit_hit;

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

  assign o_syndrome    = SYNDROME_W'({overall, syndrome, o_tag_err});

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

endmodule
