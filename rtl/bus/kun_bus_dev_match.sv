// =============================================================================
// kun_bus_dev_match.sv
// Device range lookup for one address
// =============================================================================

module kun_bus_dev_match
  import kun_pkg::*;
(
    input  logic [NUM_DEV_RANGES-1:0]              enable_i,
    input  logic [NUM_DEV_RANGES-1:0][PADDR_W-1:0] base_i,
    input  logic [NUM_DEV_RANGES-1:0][PADDR_W-1:0] limit_i,
    input  logic [       PADDR_W-1:0]              addr_i,
    output logic                                   hit_o
);

  `include "kun_assert.svh"

  logic [NUM_DEV_RANGES-1:0] range_hit;

  // Both limits are inclusive
  always_comb begin
    for (int r = 0; r < NUM_DEV_RANGES; r++) begin
      range_hit[r] = enable_i[r] && (addr_i >= base_i[r]) && (addr_i <= limit_i[r]);
    end
  end

  assign hit_o = |range_hit;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_FINAL(hit_needs_enabled_range, !hit_o || (|enable_i))

  for (genvar r = 0; r < NUM_DEV_RANGES; r++) begin : g_check
    `KUN_ASSERT_FINAL(inverted_range_never_hits, (base_i[r] <= limit_i[r]) || !range_hit[r])
  end

endmodule
