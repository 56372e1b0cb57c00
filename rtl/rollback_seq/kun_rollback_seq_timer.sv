// =============================================================================
// kun_rollback_seq_timer.sv
// Halt and invalidate acknowledge timer of one core
// =============================================================================

module kun_rollback_seq_timer
  import kun_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [CYCLE_LIMIT_W-1:0] limit_i,
    input  logic                     halt_wait_i,
    input  logic                     halt_own_i,
    input  logic                     halt_acked_i,
    input  logic                     inv_wait_i,
    input  logic                     inv_seen_i,
    input  logic                     restart_i,
    input  logic                     bus_idle_i,
    input  logic                     held_i,
    input  logic                     drain_i,
    output logic                     expired_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Count
  // ---------------------------------------------------------------------------

  logic                     waiting;
  logic                     reached;
  logic [CYCLE_LIMIT_W-1:0] wait_d;
  logic [CYCLE_LIMIT_W-1:0] wait_q;

  // The count is compared by magnitude, so a limit lowered below the count
  // of a wait in progress expires that wait at once.
  assign waiting   = (halt_wait_i && halt_own_i && !halt_acked_i) || (inv_wait_i && !inv_seen_i);
  assign reached   = wait_q >= limit_i;
  assign expired_o = waiting && reached;

  // Waits for an acknowledge do not count while the bus is busy, nor while
  // a draining halt holds the core's own data request by ready low. A halt
  // without drain holds the request itself until the acknowledge, so there
  // the held cycles count.
  always_comb begin
    wait_d = wait_q;
    if (!waiting || restart_i) begin
      wait_d = '0;
    end else if (bus_idle_i && !(held_i && drain_i) && !reached) begin
      wait_d = wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(idle_unless_waiting, !waiting |=> (wait_q == '0), clk_i, rst_ni)
  `KUN_ASSERT(idle_before_own_halt, (halt_wait_i && !halt_own_i && !inv_wait_i) |=> (wait_q == '0),
              clk_i, rst_ni)
  `KUN_ASSERT(count_stops_at_limit, (wait_q >= limit_i) |=> (wait_q <= $past(wait_q)), clk_i,
              rst_ni)
  `KUN_ASSERT(count_steps_by_one, (wait_q != $past(wait_q)) |-> ((wait_q == '0) || (wait_q == $past
                                  (wait_q) + 1'b1)), clk_i, rst_ni)

endmodule
