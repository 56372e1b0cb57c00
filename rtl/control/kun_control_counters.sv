// =============================================================================
// kun_control_counters.sv
// Event, stall and bank cycle counters
// =============================================================================

module kun_control_counters
  import kun_pkg::*;
#(
    parameter int unsigned NUM_COUNT = 23
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic [NUM_COUNT-1:0]            strobe_i,
    output logic [NUM_COUNT-1:0][CNT_W-1:0] count_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Strobe stage
  // ---------------------------------------------------------------------------

  // Strobes arrive from other units' logic, so they are registered before
  // the incrementers to keep each counter's path to one 32-bit increment.
  logic [NUM_COUNT-1:0] strobe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= strobe_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic [NUM_COUNT-1:0][CNT_W-1:0] count_d;
  logic [NUM_COUNT-1:0][CNT_W-1:0] count_q;

  always_comb begin
    for (int index = 0; index < NUM_COUNT; index++) begin
      if (clear_i) begin
        count_d[index] = '0;
      end else begin
        count_d[index] = count_q[index] + CNT_W'(strobe_q[index]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(counters_cleared, clear_i |=> (count_q == '0), clk_i, rst_ni)

  for (genvar index = 0; index < NUM_COUNT; index++) begin : gen_counter_assert
    `KUN_ASSERT(counter_steps,
                (!clear_i && strobe_q[index]) |=> (count_q[index] != $past(count_q[index])), clk_i,
                rst_ni)
  end

endmodule
