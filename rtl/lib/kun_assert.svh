// =============================================================================
// kun_assert.svh
// Labelled assertion, assumption and cover macros
// =============================================================================

`ifndef KUN_ASSERT_SVH
`define KUN_ASSERT_SVH

// A property that contains a comma must be wrapped in parentheses, because
// the preprocessor would otherwise split it into two macro arguments.

`ifndef SYNTHESIS

// -----------------------------------------------------------------------------
// Concurrent
// -----------------------------------------------------------------------------

// The disable condition is counted by Verilator lint as a synchronous use of
// the reset and reported as SYNCASYNCNET. The warning is waived inside the
// macros only, because disable iff is asynchronous.

`define KUN_ASSERT(name, prop, clk, rst_n)                                    \
  /* verilator lint_off SYNCASYNCNET */                                       \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop))        \
  else $error("assertion %m failed");                                         \
  /* verilator lint_on SYNCASYNCNET */

`define KUN_ASSUME(name, prop, clk, rst_n)                                    \
  /* verilator lint_off SYNCASYNCNET */                                       \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop))        \
  else $error("assumption %m failed");                                        \
  /* verilator lint_on SYNCASYNCNET */

`define KUN_COVER(name, prop, clk, rst_n)                                     \
  /* verilator lint_off SYNCASYNCNET */                                       \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));        \
  /* verilator lint_on SYNCASYNCNET */

// -----------------------------------------------------------------------------
// Immediate
// -----------------------------------------------------------------------------

// Combinational check, evaluated once the time step has settled
`define KUN_ASSERT_FINAL(name, expr)                                          \
  name: assert final (expr)                                                   \
  else $error("assertion %m failed");

// Elaboration check on parameters
`define KUN_ASSERT_INIT(name, expr)                                           \
  initial begin : name                                                        \
    assert (expr)                                                             \
    else $fatal(1, "assertion %m failed");                                    \
  end

`else

`define KUN_ASSERT(name, prop, clk, rst_n)
`define KUN_ASSUME(name, prop, clk, rst_n)
`define KUN_COVER(name, prop, clk, rst_n)
`define KUN_ASSERT_FINAL(name, expr)
`define KUN_ASSERT_INIT(name, expr)

`endif

`endif
