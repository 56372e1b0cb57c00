// =============================================================================
// kun_clock_gate.sv
// Integrated clock gate wrapper
// =============================================================================

`include "kun_assert.svh"

module kun_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef KUN_ASAP7

  // ---------------------------------------------------------------------------
  // ASAP7 cell
  // ---------------------------------------------------------------------------

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  // ---------------------------------------------------------------------------
  // Behavioral latch gate
  // ---------------------------------------------------------------------------

  logic enable_latched;

  // Transparent while the clock is low, so the enable cannot glitch clk_o
  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & enable_latched;

`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(enable_known, !$isunknown(en_i | test_en_i), clk_i, 1'b1)

  `KUN_COVER(gated_off, !en_i && !test_en_i, clk_i, 1'b1)

  `KUN_COVER(test_override, !en_i && test_en_i, clk_i, 1'b1)

endmodule
