// SECDED (72,64) decoder

module pt_secded_dec
  import pt_data_pkg::*;
(
  input  ecc_data_t  i_data,
  input  ecc_check_t i_check,
  output ecc_data_t  o_data,
  output logic       o_corrected,
  output logic       o_uncorrectable,
  output ecc_check_t o_syndrome
);

  ecc_check_t expected_check;
  ecc_check_t syndrome;
  ecc_data_t  flip;
  logic       check_bit_error;

  // Recompute check bits
  pt_secded_enc u_enc (
    .i_data (i_data),
    .o_check(expected_check)
  );

  assign syndrome   = expected_check ^ i_check;
  assign o_syndrome = syndrome;

  // Locate a single data-bit error
  for (genvar i = 0; i < ECC_DATA_W; i++) begin : g_bit
    localparam ecc_check_t COLUMN = ecc_column(i);
    assign flip[i] = (syndrome == COLUMN);
  end

  // A weight-1 syndrome is an error in a check bit, so the data is already right
  assign check_bit_error = $onehot(syndrome);

  // Classify and correct
  assign o_data          = i_data ^ flip;
  assign o_corrected     = (|flip) | check_bit_error;
  assign o_uncorrectable = (|syndrome) & ~o_corrected;

`ifndef SYNTHESIS
  // One flip at most, and never both flags
  always_comb begin
    if (!$isunknown({i_data, i_check})) begin
      assert final ($onehot0(flip));
      assert final (!(o_corrected && o_uncorrectable));
    end
  end
`endif

endmodule
