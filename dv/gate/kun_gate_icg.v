// =============================================================================
// kun_gate_icg.v
// Simulation model of the ASAP7 clock-gate cell
// =============================================================================

// Stands in for the Liberty state table, which Yosys cannot turn into a
// model. The module and pin names are those of the PDK cell.

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latched;

  // Transparent while the clock is low
  always @(*) begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latched;

endmodule
