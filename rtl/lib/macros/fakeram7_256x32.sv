// =============================================================================
// fakeram7_256x32.sv
// Simulation model of the ASAP7 256x32 fakeram macro
// =============================================================================

`include "kun_assert.svh"

// Simulation only. The module and pin names are those of the PDK macro, so
// synthesis must take the macro from the PDK and never read this file.

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [255:0][31:0] mem_q;

  // The read port shows the word as it was before a write in the same cycle.
  // It holds while the macro is not enabled, where the real macro is
  // unknown.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
      rd_out <= mem_q[addr_in];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(control_known, !$isunknown(ce_in) && (!ce_in || !$isunknown(we_in ^ (^addr_in))),
              clk, 1'b1)

endmodule
