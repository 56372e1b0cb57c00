// =============================================================================
// kun_checkpoint.sv
// Checkpoint slots, undo banks and restore walk
// =============================================================================

module kun_checkpoint
  import kun_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  kun_cfg_t                                               cfg_i,
    input  kun_mode_e                                              mode_i,
    input  logic                                                   entry_i,
    input  kun_boundary_t                                          boundary_i,
    input  kun_undo_wr_lanes_t                                     undo_wr_i,
    input  kun_sig_result_t                                        sig_result_i,
    input  logic               [STORE_SEQ_W-1:0]                   store_seq_i,
    input  logic                                                   freeze_i,
    input  logic                                                   wake_warn_i,
    input  logic                                                   wake_all_i,
    output logic                                                   slot_ready_o,
    output logic               [       SLOT_W:0]                   used_o,
    output kun_verified_t                                          verified_o,
    output logic                                                   all_verified_o,
    output kun_target_t                                            target_o,
    input  logic                                                   restore_start_i,
    output logic                                                   restore_done_o,
    output logic               [  NUM_LANES-1:0][SHADOW_IDX_W-1:0] shadow_rd_idx_o,
    input  logic               [  NUM_LANES-1:0][  ECC_CODE_W-1:0] shadow_rd_code_i,
    output kun_rest_wr_lanes_t                                     rest_wr_o,
    output kun_pwr_e           [  NUM_SLOTS-1:0]                   bank_pwr_o,
    output kun_err_t                                               err_o
);

  `include "kun_assert.svh"

  // Unit body not built yet: outputs are held idle and inputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  assign slot_ready_o = '0;
  assign used_o = '0;
  assign verified_o = '0;
  assign all_verified_o = '0;
  assign target_o = '0;
  assign restore_done_o = '0;
  assign shadow_rd_idx_o = '0;
  assign rest_wr_o = '0;
  assign bank_pwr_o = '0;
  assign err_o = '0;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
