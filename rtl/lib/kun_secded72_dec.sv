// =============================================================================
// kun_secded72_dec.sv
// (72,64) Hsiao SEC-DED decoder and corrector
// =============================================================================

`include "kun_assert.svh"

module kun_secded72_dec
  import kun_pkg::*;
  import kun_ecc_pkg::*;
(
    input  logic [ECC_CODE_W-1:0] code_i,
    output logic [ECC_DATA_W-1:0] data_o,
    output logic [ECC_CODE_W-1:0] code_o,
    output logic                  single_err_o,
    output logic                  double_err_o
);

  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_CODE_W-1:0] flip;

  // Syndrome
  assign syndrome = secded72_check(code_i[ECC_DATA_W-1:0]) ^ code_i[ECC_CODE_W-1:ECC_DATA_W];

  // Error position
  always_comb begin
    for (int i = 0; i < ECC_DATA_W; i++) begin
      flip[i] = syndrome == SECDED72_COL[i];
    end
    for (int k = 0; k < ECC_CHECK_W; k++) begin
      flip[ECC_DATA_W+k] = syndrome == ECC_CHECK_W'(1 << k);
    end
  end

  // Correction
  assign code_o       = code_i ^ flip;
  assign data_o       = code_o[ECC_DATA_W-1:0];

  // An odd syndrome that matches no column comes from three or more flipped
  // bits. It is reported as uncorrectable and the word is left as it is.
  assign single_err_o = |flip;
  assign double_err_o = (|syndrome) & ~single_err_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_FINAL(one_bit_corrected, $onehot0(flip))

  `KUN_ASSERT_FINAL(errors_exclusive, !(single_err_o && double_err_o))

  `KUN_ASSERT_FINAL(clean_word_unchanged, (|syndrome) || (code_o == code_i))

endmodule
