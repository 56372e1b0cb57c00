// =============================================================================
// kun_secded72_enc.sv
// (72,64) Hsiao SEC-DED encoder
// =============================================================================

`include "kun_assert.svh"

module kun_secded72_enc
  import kun_pkg::*;
  import kun_ecc_pkg::*;
(
    input  logic [ECC_DATA_W-1:0] data_i,
    output logic [ECC_CODE_W-1:0] code_o
);

  assign code_o = {secded72_check(data_i), data_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(check_matrix_valid, secded72_table_ok())

  `KUN_ASSERT_FINAL(data_passed_through, code_o[ECC_DATA_W-1:0] == data_i)

endmodule
