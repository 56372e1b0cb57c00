// =============================================================================
// kun_sb_lane_enc.sv
// (13,8) SEC-DED encoder for a store-buffer byte lane
// =============================================================================

`include "kun_assert.svh"

module kun_sb_lane_enc
  import kun_pkg::*;
  import kun_ecc_pkg::*;
(
    input  logic [SB_LANE_DATA_W-1:0] data_i,
    output logic [SB_LANE_CODE_W-1:0] code_o
);

  assign code_o = {sb_lane_check(data_i), data_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(check_matrix_valid, sb_lane_table_ok())

  `KUN_ASSERT_FINAL(data_passed_through, code_o[SB_LANE_DATA_W-1:0] == data_i)

endmodule
