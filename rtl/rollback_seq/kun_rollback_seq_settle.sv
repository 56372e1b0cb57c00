// =============================================================================
// kun_rollback_seq_settle.sv
// Quiesce floor and leading-core retirement gap
// =============================================================================

module kun_rollback_seq_settle (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic detect_i,
    input  logic quiesce_i,
    input  logic lead_retire_i,
    output logic drained_o,
    output logic settled_o
);

  `include "kun_assert.svh"

  // A leading-core record sets its dirty bit in the checkpoint unit seven
  // cycles after it is retired, so the quiesce ends no earlier than
  // RECORD_DRAIN cycles after the last retirement. Reads do not need the
  // QUIESCE_MIN floor, because a read not on AR at detection is dropped, but
  // the floor is kept so that the recovery timing stays as budgeted.
  localparam int unsigned RECORD_DRAIN = 6;
  localparam int unsigned QUIESCE_MIN = 10;
  localparam int unsigned DRAIN_W = $clog2(RECORD_DRAIN + 1);
  localparam int unsigned SETTLE_W = $clog2(QUIESCE_MIN + 1);

  // ---------------------------------------------------------------------------
  // Quiesce floor
  // ---------------------------------------------------------------------------

  logic [SETTLE_W-1:0] settle_d;
  logic [SETTLE_W-1:0] settle_q;

  always_comb begin
    settle_d = settle_q;
    if (quiesce_i && (settle_q != SETTLE_W'(QUIESCE_MIN))) begin
      settle_d = settle_q + SETTLE_W'(1);
    end
    if (detect_i) begin
      settle_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= settle_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles since the leading core's last retirement record
  // ---------------------------------------------------------------------------

  logic [DRAIN_W-1:0] retire_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_gap_q <= '0;
    end else if (lead_retire_i) begin
      retire_gap_q <= '0;
    end else if (retire_gap_q != DRAIN_W'(RECORD_DRAIN)) begin
      retire_gap_q <= retire_gap_q + DRAIN_W'(1);
    end
  end

  assign drained_o = (retire_gap_q == DRAIN_W'(RECORD_DRAIN));
  assign settled_o = (settle_q == SETTLE_W'(QUIESCE_MIN)) && drained_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(no_detect_in_quiesce, !(detect_i && quiesce_i), clk_i, rst_ni)
  `KUN_ASSERT(settle_in_range, settle_q <= SETTLE_W'(QUIESCE_MIN), clk_i, rst_ni)
  `KUN_ASSERT(retire_gap_in_range, retire_gap_q <= DRAIN_W'(RECORD_DRAIN), clk_i, rst_ni)
  `KUN_ASSERT(drained_after_retire, lead_retire_i |=> !drained_o, clk_i, rst_ni)

endmodule
