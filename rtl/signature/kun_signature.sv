// =============================================================================
// kun_signature.sv
// Pipelined CRC-64 retirement signatures
// =============================================================================

module kun_signature
  import kun_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  kun_cfg_t                        cfg_i,
    input  kun_mode_e                       mode_i,
    input  logic                            flush_i,
    input  logic                            count_load_i,
    input  kun_target_t                     target_i,
    input  kun_rec_lanes_t                  lead_rec_i,
    input  kun_rec_lanes_t                  trail_rec_i,
    input  kun_boundary_t                   boundary_i,
    output logic            [RET_CNT_W-1:0] lead_count_o,
    output logic            [RET_CNT_W-1:0] trail_count_o,
    output kun_sig_result_t                 result_o,
    output kun_err_t                        err_o
);

  `include "kun_assert.svh"

  // Unit body not built yet: outputs are held idle and inputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  assign lead_count_o = '0;
  assign trail_count_o = '0;
  assign result_o = '0;
  assign err_o = '0;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
