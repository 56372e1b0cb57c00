// =============================================================================
// kun_skew_line.sv
// Delay line with a programmable tap of 1 to 4
// =============================================================================

module kun_skew_line
  import kun_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic [SKEW_W-1:0] skew_i,
    input  logic [ WIDTH-1:0] data_i,
    output logic [ WIDTH-1:0] first_o,
    output logic [ WIDTH-1:0] data_o
);

  `include "kun_assert.svh"

  logic [MAX_SKEW-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (flush_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[MAX_SKEW-2:0], data_i};
    end
  end

  // Tap 0 holds data delayed by one cycle
  assign first_o = stage_q[0];

  always_comb begin
    data_o = stage_q[0];
    for (int tap = 1; tap < MAX_SKEW; tap++) begin
      if (skew_i == SKEW_W'(tap + 1)) begin
        data_o = stage_q[tap];
      end
    end
  end

  `KUN_ASSERT(skew_in_range, (skew_i >= SKEW_W'(1)) && (skew_i <= SKEW_W'(MAX_SKEW)), clk_i, rst_ni)

endmodule
