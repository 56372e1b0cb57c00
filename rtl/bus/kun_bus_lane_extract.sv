// =============================================================================
// kun_bus_lane_extract.sv
// Right-justify and zero-extend read data
// =============================================================================

module kun_bus_lane_extract
  import kun_pkg::*;
(
    input  logic      [AXI_DATA_W-1:0] data_i,
    input  logic      [           2:0] offset_i,
    input  kun_size_e                  size_i,
    output logic      [      XLEN-1:0] data_o
);

  `include "kun_assert.svh"

  logic [AXI_DATA_W-1:0] shifted;

  assign shifted = data_i >> {offset_i, 3'b000};

  always_comb begin
    unique case (size_i)
      SIZE_B:  data_o = {56'd0, shifted[7:0]};
      SIZE_H:  data_o = {48'd0, shifted[15:0]};
      SIZE_W:  data_o = {32'd0, shifted[31:0]};
      default: data_o = shifted;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_FINAL(lowest_byte_at_offset, data_o[7:0] == data_i[{offset_i, 3'b000}+:8])

  `KUN_ASSERT_FINAL(zero_extended,
                    ((size_i == SIZE_D) || (data_o[XLEN-1:32] == '0)) &&
                    ((size_i == SIZE_D) || (size_i == SIZE_W) || (data_o[31:16] == '0)) &&
                    ((size_i != SIZE_B) || (data_o[15:8] == '0)))

endmodule
