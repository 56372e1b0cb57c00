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

  // The output is taken from the flop alone, so every release of the reset
  // tree is timed to clk_i. A low pulse too short to clear the flops does not
  // reach the tree.
  assign rst_no = sync_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // These checks watch the reset itself, so they are never disabled.
  `KUN_ASSERT(assert_follows_input, !rst_ni |-> !rst_no, clk_i, 1'b1)

  `KUN_ASSERT(release_after_two_edges, $rose(rst_no) |-> ($past(rst_ni) && $past(rst_ni, 2)),
              clk_i, 1'b1)

  `KUN_COVER(released, $rose(rst_no), clk_i, 1'b1)

endmodule
