// SECDED (72,64) encoder

module pt_secded_enc
  import pt_data_pkg::*;
(
  input  ecc_data_t  i_data,
  output ecc_check_t o_check
);

  // Each check bit is the parity of its row of the matrix
  always_comb begin
    for (int unsigned j = 0; j < ECC_CHECK_W; j++) begin
      o_check[j] = ^(i_data & ECC_MATRIX[j]);
    end
  end

endmodule
