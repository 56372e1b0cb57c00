// =============================================================================
// kun_io.sv
// Device ranges, drain points, replay and interrupts
// =============================================================================

module kun_io
  import kun_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            clk_check_i,
    input  logic                            rst_ni,
    input  kun_cfg_t                        cfg_i,
    input  kun_mode_e                       mode_i,
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  kun_dreq_t                       req_i,
    input  logic                            req_device_i,
    output kun_drsp_t                       rsp_o,
    input  logic                            rsp_ready_i,
    input  kun_rec_lanes_t                  rec_i,
    output logic                            close_req_o,
    input  logic                            close_ack_i,
    output logic                            close_after_o,
    input  logic                            all_verified_i,
    input  kun_verified_t                   verified_i,
    output kun_sb_wait_t                    sb_wait_o,
    input  logic                            sb_wait_clear_i,
    input  logic                            drain_ok_i,
    output logic                            chk_valid_o,
    input  logic                            chk_ready_i,
    output kun_chk_req_t                    chk_req_o,
    input  kun_chk_rsp_t                    chk_rsp_i,
    input  logic                            quiesce_i,
    input  logic                            squash_i,
    input  logic                            resumed_i,
    output logic                            idle_o,
    input  logic           [   NUM_IRQ-1:0] irq_sync_i,
    input  logic                            bus_err_irq_i,
    output logic           [CORE_IRQ_W-1:0] lead_irq_o,
    output kun_err_t                        err_o
);

  `include "kun_assert.svh"

  // Unit body not built yet: outputs are held idle and inputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  assign req_ready_o = '0;
  assign rsp_o = '0;
  assign close_req_o = '0;
  assign close_after_o = '0;
  assign sb_wait_o = '0;
  assign chk_valid_o = '0;
  assign chk_req_o = '0;
  assign idle_o = '0;
  assign lead_irq_o = '0;
  assign err_o = '0;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
