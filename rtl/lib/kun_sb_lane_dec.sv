// =============================================================================
// kun_sb_lane_dec.sv
// (13,8) SEC-DED decoder for a store-buffer byte lane
// =============================================================================

`include "kun_assert.svh"

module kun_sb_lane_dec
  import kun_pkg::*;
  import kun_ecc_pkg::*;
(
    input  logic [SB_LANE_CODE_W-1:0] code_i,
    output logic [SB_LANE_DATA_W-1:0] data_o,
    output logic [SB_LANE_CODE_W-1:0] code_o,
    output logic                      single_err_o,
    output logic                      double_err_o
);

  logic [SB_LANE_CHECK_W-1:0] syndrome;
  logic [ SB_LANE_CODE_W-1:0] flip;

  // Syndrome
  assign syndrome = sb_lane_check(
      code_i[SB_LANE_DATA_W-1:0]
  ) ^ code_i[SB_LANE_CODE_W-1:SB_LANE_DATA_W];

  // Error position
  always_comb begin
    for (int i = 0; i < SB_LANE_DATA_W; i++) begin
      flip[i] = syndrome == SB_LANE_COL[i];
    end
    for (int k = 0; k < SB_LANE_CHECK_W; k++) begin
      flip[SB_LANE_DATA_W+k] = syndrome == SB_LANE_CHECK_W'(1 << k);
    end
  end

  // Correction
  assign code_o       = code_i ^ flip;
  assign data_o       = code_o[SB_LANE_DATA_W-1:0];

  // Odd syndromes that match no column are reported as uncorrectable.
  assign single_err_o = |flip;
  assign double_err_o = (|syndrome) & ~single_err_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_FINAL(one_bit_corrected, $onehot0(flip))

  `KUN_ASSERT_FINAL(errors_exclusive, !(single_err_o && double_err_o))

  `KUN_ASSERT_FINAL(clean_word_unchanged, (|syndrome) || (code_o == code_i))

endmodule
