// =============================================================================
// kun_shadow.sv
// Shadow architectural state with first-write detection
// =============================================================================

module kun_shadow
  import kun_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  kun_mode_e                                            mode_i,
    input  kun_rec_lanes_t                                       rec_i,
    input  kun_epoch_t         [NUM_LANES-1:0]                   rec_epoch_i,
    output kun_undo_wr_lanes_t                                   undo_wr_o,
    input  logic               [NUM_LANES-1:0][SHADOW_IDX_W-1:0] rd_idx_i,
    output logic               [NUM_LANES-1:0][  ECC_CODE_W-1:0] rd_code_o,
    input  kun_rest_wr_lanes_t                                   wr_i,
    input  logic                                                 init_i,
    input  logic               [     XLEN-1:0]                   entry_pc_i,
    input  logic                                                 pc_load_i,
    input  logic               [     XLEN-1:0]                   pc_i,
    output logic               [     XLEN-1:0]                   pc_o,
    output kun_err_t                                             err_o
);

  `include "kun_assert.svh"

  // Unit body not built yet: outputs are held idle and inputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  assign undo_wr_o = '0;
  assign rd_code_o = '0;
  assign pc_o = '0;
  assign err_o = '0;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
