// =============================================================================
// kun_core_harness.sv
// Port stand-in for core model tests without the block
// =============================================================================

// Every signal is an input here so that the test can drive the block side
// (the *_o names) from Python. The names match the top level's core ports.
module kun_core_harness
  import kun_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // -------------------------------------------------------------------------
    // Core 0
    // -------------------------------------------------------------------------
    input kun_retire_lanes_t                  core0_retire_i,
    input logic                               core0_dreq_valid_i,
    input logic                               core0_dreq_ready_o,
    input kun_dreq_t                          core0_dreq_i,
    input kun_drsp_t                          core0_drsp_o,
    input logic                               core0_freq_valid_i,
    input logic                               core0_freq_ready_o,
    input kun_freq_t                          core0_freq_i,
    input kun_frsp_t                          core0_frsp_o,
    input kun_restore_t                       core0_restore_o,
    input logic                               core0_halt_ack_i,
    input logic                               core0_inv_ack_i,
    input logic              [CORE_IRQ_W-1:0] core0_irq_o,

    // -------------------------------------------------------------------------
    // Core 1
    // -------------------------------------------------------------------------
    input kun_retire_lanes_t                  core1_retire_i,
    input logic                               core1_dreq_valid_i,
    input logic                               core1_dreq_ready_o,
    input kun_dreq_t                          core1_dreq_i,
    input kun_drsp_t                          core1_drsp_o,
    input logic                               core1_freq_valid_i,
    input logic                               core1_freq_ready_o,
    input kun_freq_t                          core1_freq_i,
    input kun_frsp_t                          core1_frsp_o,
    input kun_restore_t                       core1_restore_o,
    input logic                               core1_halt_ack_i,
    input logic                               core1_inv_ack_i,
    input logic              [CORE_IRQ_W-1:0] core1_irq_o,

    output logic alive_o
);

  assign alive_o = rst_ni;

endmodule
