// =============================================================================
// kun_sb_addr_match.sv
// Store-buffer address match within Hamming distance one
// =============================================================================

`include "kun_assert.svh"

module kun_sb_addr_match
  import kun_pkg::*;
(
    input  logic [SB_ADDR_CODE_W-1:0] stored_i,
    input  logic [SB_ADDR_CODE_W-1:0] probe_i,
    output logic                      hit_o,
    output logic                      uncorrectable_o
);

  // ---------------------------------------------------------------------------
  // Saturating count tree
  // ---------------------------------------------------------------------------

  // Counts are thermometer coded and saturate at three: bit 0 is set for at
  // least one differing bit, bit 1 for at least two and bit 2 for at least
  // three. A full 44-bit population count is never formed. Mapped by Yosys and
  // ABC to two-input gates, the compare and tree are 13 levels deep, and 16
  // with kun_sb_addr_enc in front.

  localparam int unsigned COUNT_W = 3;
  localparam int unsigned LEVELS = $clog2(SB_ADDR_CODE_W);
  localparam int unsigned LEAVES = 2 ** LEVELS;

  function automatic logic [COUNT_W-1:0] merge(input logic [COUNT_W-1:0] left,
                                               input logic [COUNT_W-1:0] right);
    logic [COUNT_W-1:0] sum;
    sum[0] = left[0] | right[0];
    sum[1] = left[1] | right[1] | (left[0] & right[0]);
    sum[2] = left[2] | right[2] | (left[1] & right[0]) | (left[0] & right[1]);
    return sum;
  endfunction

  logic [SB_ADDR_CODE_W-1:0] diff;

  // Level l uses only its first LEAVES >> l entries, and bit 0 of the root is
  // not needed because a hit covers both distance zero and distance one.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][LEAVES-1:0][COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare
  assign diff = stored_i ^ probe_i;

  // Pairwise merge
  always_comb begin
    count = '0;

    for (int i = 0; i < SB_ADDR_CODE_W; i++) begin
      count[0][i][0] = diff[i];
    end

    for (int level = 1; level <= LEVELS; level++) begin
      for (int i = 0; i < (LEAVES >> level); i++) begin
        count[level][i] = merge(count[level-1][2*i], count[level-1][2*i+1]);
      end
    end
  end

  // Distance classes
  assign hit_o           = ~count[LEVELS][0][1];
  assign uncorrectable_o = count[LEVELS][0][1] & ~count[LEVELS][0][2];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_FINAL(classes_exclusive, !(hit_o && uncorrectable_o))

  `KUN_ASSERT_FINAL(exact_match_hits, (stored_i != probe_i) || hit_o)

endmodule
