// =============================================================================
// kun_sb_addr_enc.sv
// (44,37) SEC-DED encoder for store-buffer addresses
// =============================================================================

`include "kun_assert.svh"

module kun_sb_addr_enc
  import kun_pkg::*;
  import kun_ecc_pkg::*;
(
    input  logic [SB_ADDR_DATA_W-1:0] addr_i,  // address bits 39 to 3
    output logic [SB_ADDR_CODE_W-1:0] code_o
);

  assign code_o = {sb_addr_check(addr_i), addr_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(check_matrix_valid, sb_addr_table_ok())

  `KUN_ASSERT_FINAL(data_passed_through, code_o[SB_ADDR_DATA_W-1:0] == addr_i)

endmodule
