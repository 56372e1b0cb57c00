// =============================================================================
// kun_reset_sync.sv
// Active-low reset synchronizer
// =============================================================================

`include "kun_assert.svh"

module kun_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  // Assert at once, release on the second clock edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // The input is also ANDed in, so the output is low from the first moment
  // of a reset even where the flops saw no falling edge, as at the start of a
  // simulation that begins in reset.
  assign rst_no = sync_q && rst_ni;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // These checks watch the reset itself, so they are never disabled. A reset
  // that is already low when simulation starts gives no falling edge, so the
  // output is checked from the second edge of a reset on.
  `KUN_ASSERT(assert_follows_input, (!rst_ni && $past(!rst_ni)) |-> !rst_no, clk_i, 1'b1)

  `KUN_ASSERT(release_after_two_edges, $rose(rst_no) |-> ($past(rst_ni) && $past(rst_ni, 2)),
              clk_i, 1'b1)

  `KUN_COVER(released, $rose(rst_no), clk_i, 1'b1)

endmodule
