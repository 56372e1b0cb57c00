// =============================================================================
// kun_store_buffer.sv
// Gated store buffer with forwarding and drain
// =============================================================================

module kun_store_buffer
  import kun_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  kun_cfg_t                   cfg_i,
    input  kun_mode_e                  mode_i,
    input  logic                       st_valid_i,
    output logic                       st_ready_o,
    input  kun_dreq_t                  st_req_i,
    input  logic                       st_device_i,
    input  logic                       ld_valid_i,
    output logic                       ld_ready_o,
    input  kun_dreq_t                  ld_req_i,
    output kun_drsp_t                  ld_rsp_o,
    output logic                       bus_ld_valid_o,
    input  logic                       bus_ld_ready_i,
    output kun_ld_req_t                bus_ld_req_o,
    input  kun_ld_rsp_t                bus_ld_rsp_i,
    output logic                       wr_burst_valid_o,
    input  logic                       wr_burst_ready_i,
    output kun_wr_burst_t              wr_burst_o,
    output logic                       wr_beat_valid_o,
    input  logic                       wr_beat_ready_i,
    output kun_wr_beat_t               wr_beat_o,
    input  kun_wr_done_t               wr_done_i,
    input  kun_boundary_t              boundary_i,
    input  kun_verified_t              verified_i,
    input  logic                       squash_i,
    input  logic                       flush_i,
    input  logic                       count_load_i,
    input  kun_target_t                target_i,
    input  kun_sb_wait_t               wait_i,
    output logic                       wait_clear_o,
    output logic          [SB_IDX_W:0] used_o,
    output logic                       empty_o,
    output kun_err_t                   err_o
);

  `include "kun_assert.svh"

  // Unit body not built yet: outputs are held idle and inputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  assign st_ready_o = '0;
  assign ld_ready_o = '0;
  assign ld_rsp_o = '0;
  assign bus_ld_valid_o = '0;
  assign bus_ld_req_o = '0;
  assign wr_burst_valid_o = '0;
  assign wr_burst_o = '0;
  assign wr_beat_valid_o = '0;
  assign wr_beat_o = '0;
  assign wait_clear_o = '0;
  assign used_o = '0;
  assign empty_o = '0;
  assign err_o = '0;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
