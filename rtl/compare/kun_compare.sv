// =============================================================================
// kun_compare.sv
// Field-wise request comparison and self-test
// =============================================================================

module kun_compare
  import kun_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  kun_mode_e                     mode_i,
    input  logic                          flush_i,
    input  logic                          count_load_i,
    input  kun_target_t                   target_i,
    input  logic                          lead_dreq_valid_i,
    input  kun_dreq_t                     lead_dreq_i,
    input  logic                          lead_dreq_device_i,
    input  logic                          trail_dreq_valid_i,
    input  kun_dreq_t                     trail_dreq_i,
    input  logic                          lead_freq_valid_i,
    input  kun_freq_t                     lead_freq_i,
    input  logic                          trail_freq_valid_i,
    input  kun_freq_t                     trail_freq_i,
    input  logic                          selftest_start_i,
    output logic                          selftest_busy_o,
    output logic                          selftest_fail_o,
    output logic        [STORE_SEQ_W-1:0] store_seq_o,
    output logic                          drain_ok_o,
    output kun_err_t                      err_o
);

  `include "kun_assert.svh"

  // Unit body not built yet: outputs are held idle and inputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  assign selftest_busy_o = '0;
  assign selftest_fail_o = '0;
  assign store_seq_o = '0;
  assign drain_ok_o = '0;
  assign err_o = '0;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
