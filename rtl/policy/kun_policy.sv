// =============================================================================
// kun_policy.sv
// Boundary triggers and adaptive checkpoint distance
// =============================================================================

module kun_policy
  import kun_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  kun_cfg_t                       cfg_i,
    input  kun_mode_e                      mode_i,
    input  logic                           stop_i,
    input  logic                           resumed_i,
    input  kun_target_t                    target_i,
    input  logic                           count_load_i,
    input  logic                           close_after_i,
    input  kun_rec_lanes_t                 rec_i,
    output kun_rec_lanes_t                 rec_o,
    output kun_epoch_t     [NUM_LANES-1:0] rec_epoch_o,
    output kun_boundary_t                  boundary_o,
    input  logic                           slot_ready_i,
    input  logic           [     SLOT_W:0] cb_used_i,
    input  logic           [   SB_IDX_W:0] sb_used_i,
    input  logic                           close_req_i,
    output logic                           close_ack_o,
    output logic                           wake_warn_o
);

  `include "kun_assert.svh"

  // Unit body not built yet: outputs are held idle and inputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  assign rec_o = '0;
  assign rec_epoch_o = '0;
  assign boundary_o = '0;
  assign close_ack_o = '0;
  assign wake_warn_o = '0;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
