// =============================================================================
// kun_ingress.sv
// Core port capture, routing, records and skew lines
// =============================================================================

module kun_ingress
  import kun_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               clk_check_i,
    input  logic                                               rst_ni,
    input  kun_cfg_t                                           cfg_i,
    input  kun_mode_e                                          mode_i,
    input  logic              [    SKEW_W-1:0]                 skew_i,
    input  logic                                               flush_i,
    input  kun_retire_lanes_t [ NUM_CORES-1:0]                 core_retire_i,
    input  logic              [ NUM_CORES-1:0]                 core_dreq_valid_i,
    output logic              [ NUM_CORES-1:0]                 core_dreq_ready_o,
    input  kun_dreq_t         [ NUM_CORES-1:0]                 core_dreq_i,
    output kun_drsp_t         [ NUM_CORES-1:0]                 core_drsp_o,
    input  logic              [ NUM_CORES-1:0]                 core_freq_valid_i,
    output logic              [ NUM_CORES-1:0]                 core_freq_ready_o,
    input  kun_freq_t         [ NUM_CORES-1:0]                 core_freq_i,
    output kun_frsp_t         [ NUM_CORES-1:0]                 core_frsp_o,
    output logic              [ NUM_CORES-1:0][CORE_IRQ_W-1:0] core_irq_o,
    input  logic              [ NUM_CORES-1:0][   NUM_IRQ-1:0] irq_sync_i,
    input  logic                                               bus_err_irq_i,
    input  logic              [CORE_IRQ_W-1:0]                 lead_irq_i,
    output logic              [ NUM_CORES-1:0]                 split_dreq_valid_o,
    input  logic              [ NUM_CORES-1:0]                 split_dreq_ready_i,
    output kun_dreq_t         [ NUM_CORES-1:0]                 split_dreq_o,
    input  kun_drsp_t         [ NUM_CORES-1:0]                 split_drsp_i,
    output logic              [ NUM_CORES-1:0]                 fetch_valid_o,
    input  logic              [ NUM_CORES-1:0]                 fetch_ready_i,
    output kun_freq_t         [ NUM_CORES-1:0]                 fetch_req_o,
    input  kun_frsp_t         [ NUM_CORES-1:0]                 fetch_rsp_i,
    output logic                                               st_valid_o,
    input  logic                                               st_ready_i,
    output kun_dreq_t                                          st_req_o,
    output logic                                               st_device_o,
    output logic                                               ld_valid_o,
    input  logic                                               ld_ready_i,
    output kun_dreq_t                                          ld_req_o,
    input  kun_drsp_t                                          ld_rsp_i,
    output logic                                               chk_valid_o,
    input  logic                                               chk_ready_i,
    output kun_dreq_t                                          chk_req_o,
    output logic                                               chk_device_o,
    input  kun_drsp_t                                          chk_rsp_i,
    output logic                                               chk_rsp_ready_o,
    output logic                                               cmp_lead_dreq_valid_o,
    output kun_dreq_t                                          cmp_lead_dreq_o,
    output logic                                               cmp_lead_dreq_device_o,
    output logic                                               cmp_trail_dreq_valid_o,
    output kun_dreq_t                                          cmp_trail_dreq_o,
    output logic                                               cmp_lead_freq_valid_o,
    output kun_freq_t                                          cmp_lead_freq_o,
    output logic                                               cmp_trail_freq_valid_o,
    output kun_freq_t                                          cmp_trail_freq_o,
    output kun_rec_lanes_t                                     lead_rec_o,
    output kun_rec_lanes_t                                     trail_rec_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Port enable after reset
  // ---------------------------------------------------------------------------

  // Ready outputs toward the cores are qualified by a flop that is clear in
  // reset, so no request is accepted while the logic behind the port is
  // still in reset.
  logic ports_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ports_live_q <= 1'b0;
    end else begin
      ports_live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Split mode: each core on its own bus set
  // ---------------------------------------------------------------------------

  logic split;

  assign split = (mode_i == MODE_SPLIT);

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      split_dreq_valid_o[core] = split && ports_live_q && core_dreq_valid_i[core];
      split_dreq_o[core]       = core_dreq_i[core];
      fetch_valid_o[core]      = split && ports_live_q && core_freq_valid_i[core];
      fetch_req_o[core]        = core_freq_i[core];

      core_dreq_ready_o[core]  = split && ports_live_q && split_dreq_ready_i[core];
      core_freq_ready_o[core]  = split && ports_live_q && fetch_ready_i[core];
      core_drsp_o[core]        = split ? split_drsp_i[core] : '0;
      core_frsp_o[core]        = split ? fetch_rsp_i[core] : '0;
      core_irq_o[core]         = split ? {bus_err_irq_i, irq_sync_i[core]} : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lockstep paths
  // ---------------------------------------------------------------------------

  // The lockstep capture, record formatting and skew lines are not built
  // yet. These outputs stay idle and the lockstep inputs are unused.
  assign st_valid_o             = 1'b0;
  assign st_req_o               = '0;
  assign st_device_o            = 1'b0;
  assign ld_valid_o             = 1'b0;
  assign ld_req_o               = '0;
  assign chk_valid_o            = 1'b0;
  assign chk_req_o              = '0;
  assign chk_device_o           = 1'b0;
  assign chk_rsp_ready_o        = 1'b0;
  assign cmp_lead_dreq_valid_o  = 1'b0;
  assign cmp_lead_dreq_o        = '0;
  assign cmp_lead_dreq_device_o = 1'b0;
  assign cmp_trail_dreq_valid_o = 1'b0;
  assign cmp_trail_dreq_o       = '0;
  assign cmp_lead_freq_valid_o  = 1'b0;
  assign cmp_lead_freq_o        = '0;
  assign cmp_trail_freq_valid_o = 1'b0;
  assign cmp_trail_freq_o       = '0;
  assign lead_rec_o             = '0;
  assign trail_rec_o            = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lockstep;
  assign unused_lockstep = ^{clk_check_i, cfg_i, skew_i, flush_i, core_retire_i, lead_irq_i,
                             st_ready_i, ld_ready_i, ld_rsp_i, chk_ready_i, chk_rsp_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_assert
    `KUN_ASSERT(split_ready_only_when_live, core_dreq_ready_o[core] |-> ports_live_q, clk_i, rst_ni)
    `KUN_ASSERT(split_fetch_to_own_set,
                (split && core_freq_valid_i[core] && ports_live_q) |-> fetch_valid_o[core], clk_i,
                rst_ni)
  end

endmodule
