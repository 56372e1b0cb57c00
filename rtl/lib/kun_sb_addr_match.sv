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

  // A count is thermometer coded: bit 0 is at least one differing bit, bit 1
  // at least two and bit 2 at least three. Counts are merged four at a time,
  // three levels deep, so the tree stays about nine gate levels after the
  // compare and never forms a full 44-bit population count.

  localparam int unsigned COUNT_W = 3;
  localparam int unsigned GROUP = 4;
  localparam int unsigned NUM_LEAF = (SB_ADDR_CODE_W + GROUP - 1) / GROUP;
  localparam int unsigned NUM_MID = (NUM_LEAF + GROUP - 1) / GROUP;

  function automatic logic [COUNT_W-1:0] merge(input logic [GROUP-1:0][COUNT_W-1:0] part);
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < GROUP; i++) begin
      sum |= part[i];
      for (int j = 0; j < GROUP; j++) begin
        if (j != i) begin
          sum[1] |= part[i][0] & part[j][0];
          sum[2] |= part[i][1] & part[j][0];
        end
        for (int k = 0; k < GROUP; k++) begin
          if (i < j && j < k) begin
            sum[2] |= part[i][0] & part[j][0] & part[k][0];
          end
        end
      end
    end
    return sum;
  endfunction

  logic [SB_ADDR_CODE_W-1:0]              diff;
  logic [NUM_LEAF*GROUP-1:0][COUNT_W-1:0] bit_count;
  logic [ NUM_MID*GROUP-1:0][COUNT_W-1:0] leaf_count;
  logic [         GROUP-1:0][COUNT_W-1:0] mid_count;
  // Bit 0 of the final count is not needed, because a hit covers both
  // distance zero and distance one.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       COUNT_W-1:0]              distance;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare
  assign diff = stored_i ^ probe_i;

  // Merge levels
  always_comb begin
    bit_count  = '0;
    leaf_count = '0;
    mid_count  = '0;

    for (int i = 0; i < SB_ADDR_CODE_W; i++) begin
      bit_count[i][0] = diff[i];
    end

    for (int g = 0; g < NUM_LEAF; g++) begin
      leaf_count[g] = merge(bit_count[g*GROUP+:GROUP]);
    end

    for (int g = 0; g < NUM_MID; g++) begin
      mid_count[g] = merge(leaf_count[g*GROUP+:GROUP]);
    end

    distance = merge(mid_count);
  end

  // Distance classes
  assign hit_o           = ~distance[1];
  assign uncorrectable_o = distance[1] & ~distance[2];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(tree_fits, NUM_MID <= GROUP)

  `KUN_ASSERT_FINAL(classes_exclusive, !(hit_o && uncorrectable_o))

  `KUN_ASSERT_FINAL(exact_match_hits, (stored_i != probe_i) || hit_o)

endmodule
