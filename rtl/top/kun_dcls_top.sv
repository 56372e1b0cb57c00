// =============================================================================
// kun_dcls_top.sv
// Dual-core lockstep and rollback subsystem top level
// =============================================================================

module kun_dcls_top
  import kun_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = SB_DEPTH,
    parameter int unsigned SHADOW_CSRS = NUM_CSR,
    parameter int unsigned AXI_OUTSTANDING = AXI_MAX_OUTSTAND
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,

    // -------------------------------------------------------------------------
    // Core 0
    // -------------------------------------------------------------------------
    input  kun_retire_lanes_t                  core0_retire_i,
    input  logic                               core0_dreq_valid_i,
    output logic                               core0_dreq_ready_o,
    input  kun_dreq_t                          core0_dreq_i,
    output kun_drsp_t                          core0_drsp_o,
    input  logic                               core0_freq_valid_i,
    output logic                               core0_freq_ready_o,
    input  kun_freq_t                          core0_freq_i,
    output kun_frsp_t                          core0_frsp_o,
    output kun_restore_t                       core0_restore_o,
    input  logic                               core0_halt_ack_i,
    input  logic                               core0_inv_ack_i,
    output logic              [CORE_IRQ_W-1:0] core0_irq_o,

    // -------------------------------------------------------------------------
    // Core 1
    // -------------------------------------------------------------------------
    input  kun_retire_lanes_t                  core1_retire_i,
    input  logic                               core1_dreq_valid_i,
    output logic                               core1_dreq_ready_o,
    input  kun_dreq_t                          core1_dreq_i,
    output kun_drsp_t                          core1_drsp_o,
    input  logic                               core1_freq_valid_i,
    output logic                               core1_freq_ready_o,
    input  kun_freq_t                          core1_freq_i,
    output kun_frsp_t                          core1_frsp_o,
    output kun_restore_t                       core1_restore_o,
    input  logic                               core1_halt_ack_i,
    input  logic                               core1_inv_ack_i,
    output logic              [CORE_IRQ_W-1:0] core1_irq_o,

    // -------------------------------------------------------------------------
    // Interrupt lines from the SoC, one set per core
    // -------------------------------------------------------------------------
    input logic [NUM_IRQ-1:0] irq0_i,
    input logic [NUM_IRQ-1:0] irq1_i,

    // -------------------------------------------------------------------------
    // AXI4 masters: set 0 and set 1, fetch (read only) and data
    // -------------------------------------------------------------------------
    output logic [  AXI_ID_W-1:0] m0f_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m0f_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m0f_axi_arlen_o,
    output logic [           2:0] m0f_axi_arsize_o,
    output logic [           1:0] m0f_axi_arburst_o,
    output logic                  m0f_axi_arlock_o,
    output logic [           3:0] m0f_axi_arcache_o,
    output logic [           2:0] m0f_axi_arprot_o,
    output logic [           3:0] m0f_axi_arqos_o,
    output logic                  m0f_axi_arvalid_o,
    input  logic                  m0f_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m0f_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m0f_axi_rdata_i,
    input  logic [           1:0] m0f_axi_rresp_i,
    input  logic                  m0f_axi_rlast_i,
    input  logic                  m0f_axi_rvalid_i,
    output logic                  m0f_axi_rready_o,
    output logic [  AXI_ID_W-1:0] m0d_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m0d_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m0d_axi_awlen_o,
    output logic [           2:0] m0d_axi_awsize_o,
    output logic [           1:0] m0d_axi_awburst_o,
    output logic                  m0d_axi_awlock_o,
    output logic [           3:0] m0d_axi_awcache_o,
    output logic [           2:0] m0d_axi_awprot_o,
    output logic [           3:0] m0d_axi_awqos_o,
    output logic                  m0d_axi_awvalid_o,
    input  logic                  m0d_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m0d_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m0d_axi_wstrb_o,
    output logic                  m0d_axi_wlast_o,
    output logic                  m0d_axi_wvalid_o,
    input  logic                  m0d_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m0d_axi_bid_i,
    input  logic [           1:0] m0d_axi_bresp_i,
    input  logic                  m0d_axi_bvalid_i,
    output logic                  m0d_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m0d_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m0d_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m0d_axi_arlen_o,
    output logic [           2:0] m0d_axi_arsize_o,
    output logic [           1:0] m0d_axi_arburst_o,
    output logic                  m0d_axi_arlock_o,
    output logic [           3:0] m0d_axi_arcache_o,
    output logic [           2:0] m0d_axi_arprot_o,
    output logic [           3:0] m0d_axi_arqos_o,
    output logic                  m0d_axi_arvalid_o,
    input  logic                  m0d_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m0d_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m0d_axi_rdata_i,
    input  logic [           1:0] m0d_axi_rresp_i,
    input  logic                  m0d_axi_rlast_i,
    input  logic                  m0d_axi_rvalid_i,
    output logic                  m0d_axi_rready_o,
    output logic [  AXI_ID_W-1:0] m1f_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m1f_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m1f_axi_arlen_o,
    output logic [           2:0] m1f_axi_arsize_o,
    output logic [           1:0] m1f_axi_arburst_o,
    output logic                  m1f_axi_arlock_o,
    output logic [           3:0] m1f_axi_arcache_o,
    output logic [           2:0] m1f_axi_arprot_o,
    output logic [           3:0] m1f_axi_arqos_o,
    output logic                  m1f_axi_arvalid_o,
    input  logic                  m1f_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m1f_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m1f_axi_rdata_i,
    input  logic [           1:0] m1f_axi_rresp_i,
    input  logic                  m1f_axi_rlast_i,
    input  logic                  m1f_axi_rvalid_i,
    output logic                  m1f_axi_rready_o,
    output logic [  AXI_ID_W-1:0] m1d_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m1d_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m1d_axi_awlen_o,
    output logic [           2:0] m1d_axi_awsize_o,
    output logic [           1:0] m1d_axi_awburst_o,
    output logic                  m1d_axi_awlock_o,
    output logic [           3:0] m1d_axi_awcache_o,
    output logic [           2:0] m1d_axi_awprot_o,
    output logic [           3:0] m1d_axi_awqos_o,
    output logic                  m1d_axi_awvalid_o,
    input  logic                  m1d_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m1d_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m1d_axi_wstrb_o,
    output logic                  m1d_axi_wlast_o,
    output logic                  m1d_axi_wvalid_o,
    input  logic                  m1d_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m1d_axi_bid_i,
    input  logic [           1:0] m1d_axi_bresp_i,
    input  logic                  m1d_axi_bvalid_i,
    output logic                  m1d_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m1d_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m1d_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m1d_axi_arlen_o,
    output logic [           2:0] m1d_axi_arsize_o,
    output logic [           1:0] m1d_axi_arburst_o,
    output logic                  m1d_axi_arlock_o,
    output logic [           3:0] m1d_axi_arcache_o,
    output logic [           2:0] m1d_axi_arprot_o,
    output logic [           3:0] m1d_axi_arqos_o,
    output logic                  m1d_axi_arvalid_o,
    input  logic                  m1d_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m1d_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m1d_axi_rdata_i,
    input  logic [           1:0] m1d_axi_rresp_i,
    input  logic                  m1d_axi_rlast_i,
    input  logic                  m1d_axi_rvalid_i,
    output logic                  m1d_axi_rready_o,

    // -------------------------------------------------------------------------
    // APB4 register slave
    // -------------------------------------------------------------------------
    input  logic                  s_apb_psel_i,
    input  logic                  s_apb_penable_i,
    input  logic                  s_apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input  logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input  logic [APB_STRB_W-1:0] s_apb_pstrb_i,
    input  logic [           2:0] s_apb_pprot_i,
    output logic [APB_DATA_W-1:0] s_apb_prdata_o,
    output logic                  s_apb_pready_o,
    output logic                  s_apb_pslverr_o,

    // -------------------------------------------------------------------------
    // Two-rail fault pair: 01 healthy, 10 escalated
    // -------------------------------------------------------------------------
    output logic [1:0] fault_o,

    // -------------------------------------------------------------------------
    // Supply level of each undo bank, by checkpoint slot
    // -------------------------------------------------------------------------
    output kun_pwr_e [NUM_SLOTS-1:0] undo_pwr_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Reset and clocks
  // ---------------------------------------------------------------------------

  logic rst_n;
  logic check_clk_en;
  logic clk_check;

  kun_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  kun_clock_gate u_check_gate (
      .clk_i    (clk_i),
      .en_i     (check_clk_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_check)
  );

  // ---------------------------------------------------------------------------
  // Core ports as arrays
  // ---------------------------------------------------------------------------

  kun_retire_lanes_t [NUM_CORES-1:0]                 core_retire;
  logic              [NUM_CORES-1:0]                 core_dreq_valid;
  logic              [NUM_CORES-1:0]                 core_dreq_ready;
  kun_dreq_t         [NUM_CORES-1:0]                 core_dreq;
  kun_drsp_t         [NUM_CORES-1:0]                 core_drsp;
  logic              [NUM_CORES-1:0]                 core_freq_valid;
  logic              [NUM_CORES-1:0]                 core_freq_ready;
  kun_freq_t         [NUM_CORES-1:0]                 core_freq;
  kun_frsp_t         [NUM_CORES-1:0]                 core_frsp;
  kun_restore_t      [NUM_CORES-1:0]                 core_restore;
  logic              [NUM_CORES-1:0]                 core_halt_ack;
  logic              [NUM_CORES-1:0]                 core_inv_ack;
  logic              [NUM_CORES-1:0][CORE_IRQ_W-1:0] core_irq;

  assign core_retire        = {core1_retire_i, core0_retire_i};
  assign core_dreq_valid    = {core1_dreq_valid_i, core0_dreq_valid_i};
  assign core_dreq          = {core1_dreq_i, core0_dreq_i};
  assign core_freq_valid    = {core1_freq_valid_i, core0_freq_valid_i};
  assign core_freq          = {core1_freq_i, core0_freq_i};
  assign core_halt_ack      = {core1_halt_ack_i, core0_halt_ack_i};
  assign core_inv_ack       = {core1_inv_ack_i, core0_inv_ack_i};

  assign core0_dreq_ready_o = core_dreq_ready[0];
  assign core1_dreq_ready_o = core_dreq_ready[1];
  assign core0_drsp_o       = core_drsp[0];
  assign core1_drsp_o       = core_drsp[1];
  assign core0_freq_ready_o = core_freq_ready[0];
  assign core1_freq_ready_o = core_freq_ready[1];
  assign core0_frsp_o       = core_frsp[0];
  assign core1_frsp_o       = core_frsp[1];
  assign core0_restore_o    = core_restore[0];
  assign core1_restore_o    = core_restore[1];
  assign core0_irq_o        = core_irq[0];
  assign core1_irq_o        = core_irq[1];

  // ---------------------------------------------------------------------------
  // Interrupt synchronizers
  // ---------------------------------------------------------------------------

  logic [NUM_CORES-1:0][NUM_IRQ-1:0] irq_sync;

  kun_sync #(
      .WIDTH      (NUM_CORES * NUM_IRQ),
      .RESET_VALUE('0)
  ) u_irq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i({irq1_i, irq0_i}),
      .data_o(irq_sync)
  );

  // ---------------------------------------------------------------------------
  // Internal nets
  // ---------------------------------------------------------------------------

  // Configuration and mode
  kun_cfg_t                                               cfg;
  kun_mode_e                                              mode;
  logic               [     SKEW_W-1:0]                   skew;
  logic                                                   mode_busy;
  logic                                                   start;
  logic                                                   escalate;
  logic                                                   bus_err_irq;
  logic                                                   selftest_start;
  logic                                                   selftest_busy;
  logic                                                   selftest_fail;
  kun_err_t           [NUM_ERR_SRC-1:0]                   err_src;
  kun_err_t           [NUM_ERR_SRC-1:0]                   err_log;
  logic                                                   retry_spent;
  kun_events_t                                            events;

  // Split-mode data path and fetch path toward the bus
  logic               [  NUM_CORES-1:0]                   split_dreq_valid;
  logic               [  NUM_CORES-1:0]                   split_dreq_ready;
  kun_dreq_t          [  NUM_CORES-1:0]                   split_dreq;
  kun_drsp_t          [  NUM_CORES-1:0]                   split_drsp;
  logic               [  NUM_CORES-1:0]                   fetch_valid;
  logic               [  NUM_CORES-1:0]                   fetch_ready;
  kun_freq_t          [  NUM_CORES-1:0]                   fetch_req;
  kun_frsp_t          [  NUM_CORES-1:0]                   fetch_rsp;
  logic               [  NUM_CORES-1:0]                   bus_rd_idle;
  logic               [  NUM_CORES-1:0]                   bus_wr_idle;
  logic               [  NUM_CORES-1:0]                   core_held;

  // Leading core requests in lockstep
  logic                                                   st_valid;
  logic                                                   st_ready;
  logic                                                   st_hold;
  logic                                                   st_take;
  kun_dreq_t                                              st_req;
  logic                                                   st_device;
  logic                                                   ld_valid;
  logic                                                   ld_ready;
  kun_dreq_t                                              ld_req;
  kun_drsp_t                                              ld_rsp;
  logic                                                   chk_in_valid;
  logic                                                   chk_in_ready;
  kun_dreq_t                                              chk_in_req;
  logic                                                   chk_in_device;
  kun_drsp_t                                              chk_out_rsp;
  logic                                                   chk_out_ready;
  logic               [ CORE_IRQ_W-1:0]                   lead_irq;

  // Compare feeds
  logic                                                   cmp_lead_dreq_valid;
  kun_dreq_t                                              cmp_lead_dreq;
  logic                                                   cmp_lead_dreq_device;
  logic                                                   cmp_trail_dreq_valid;
  kun_dreq_t                                              cmp_trail_dreq;
  logic                                                   cmp_lead_freq_valid;
  kun_freq_t                                              cmp_lead_freq;
  logic                                                   cmp_trail_freq_valid;
  kun_freq_t                                              cmp_trail_freq;
  logic               [STORE_SEQ_W-1:0]                   cmp_store_seq;
  logic                                                   drain_cmp_ok;

  // Records, boundaries and verification
  kun_rec_lanes_t                                         lead_rec;
  kun_rec_lanes_t                                         trail_rec;
  kun_rec_lanes_t                                         epoch_rec;
  kun_epoch_t         [  NUM_LANES-1:0]                   epoch_rec_epoch;
  kun_boundary_t                                          boundary;
  kun_sig_result_t                                        sig_result;
  kun_verified_t                                          verified;
  logic                                                   all_verified;
  logic                                                   slot_ready;
  logic               [       SLOT_W:0]                   cb_used;
  logic               [     SB_IDX_W:0]                   sb_used;
  logic               [STORE_SEQ_W-1:0]                   sb_taken_seq;
  logic                                                   sb_empty;
  logic                                                   wake_warn;
  logic                                                   close_req;
  logic                                                   close_ack;
  logic                                                   seq_close_req;
  logic                                                   policy_close_req;

  // Shadow, undo and restore
  kun_undo_wr_lanes_t                                     undo_wr;
  logic               [  NUM_LANES-1:0][SHADOW_IDX_W-1:0] shadow_rd_idx;
  logic               [  NUM_LANES-1:0][  ECC_CODE_W-1:0] shadow_rd_code;
  kun_rest_wr_lanes_t                                     rest_wr;
  logic               [       XLEN-1:0]                   shadow_pc;
  logic                                                   shadow_init;
  logic                                                   restore_start;
  logic                                                   restore_done;
  kun_target_t                                            target;
  kun_epoch_t                                             open_epoch;
  kun_pwr_e           [  NUM_SLOTS-1:0]                   bank_pwr;
  kun_pwr_e           [  NUM_SLOTS-1:0]                   bank_supply;
  logic               [  NUM_STALL-1:0]                   lead_stall;
  logic                                                   bus_wr_soc_hold;
  logic                                                   bus_wr_limit;
  logic                                                   sb_verified_wait;
  logic                                                   drain_held;
  logic                                                   sb_ecc_corrected;
  logic                                                   shadow_ecc_corrected;
  logic                                                   ckpt_ecc_corrected;

  // Sequencer controls
  logic                                                   freeze;
  logic                                                   squash;
  logic                                                   flush;
  logic                                                   quiesce;
  logic                                                   policy_stop;
  logic                                                   resumed;
  logic                                                   rollback;
  logic                                                   read_stop;
  logic                                                   rollback_start;
  logic                                                   mode_switch;
  logic                                                   lead_run;
  logic                                                   replay_pending;
  logic                                                   replay_hit;
  logic                                                   slot_free;
  logic                                                   lead_retire;
  logic                                                   wake_all;
  logic                                                   count_load;
  logic                                                   epoch_entry;
  logic                                                   close_after;
  logic                                                   io_idle;

  // Store buffer toward the bus
  logic                                                   bus_ld_valid;
  logic                                                   bus_ld_ready;
  kun_ld_req_t                                            bus_ld_req;
  kun_ld_rsp_t                                            bus_ld_rsp;
  logic                                                   wr_burst_valid;
  logic                                                   wr_burst_ready;
  kun_wr_burst_t                                          wr_burst;
  logic                                                   wr_beat_valid;
  logic                                                   wr_beat_ready;
  kun_wr_beat_t                                           wr_beat;
  kun_wr_done_t                                           wr_done;
  kun_sb_wait_t                                           sb_wait;
  logic                                                   sb_wait_clear;

  // Checked accesses toward the bus
  logic                                                   chk_valid;
  logic                                                   chk_ready;
  kun_chk_req_t                                           chk_req;
  kun_chk_rsp_t                                           chk_rsp;
  logic                                                   chk_drop;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  kun_control #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_control (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (s_apb_psel_i),
      .penable_i       (s_apb_penable_i),
      .pwrite_i        (s_apb_pwrite_i),
      .paddr_i         (s_apb_paddr_i),
      .pwdata_i        (s_apb_pwdata_i),
      .pstrb_i         (s_apb_pstrb_i),
      .pprot_i         (s_apb_pprot_i),
      .prdata_o        (s_apb_prdata_o),
      .pready_o        (s_apb_pready_o),
      .pslverr_o       (s_apb_pslverr_o),
      .cfg_o           (cfg),
      .start_o         (start),
      .mode_i          (mode),
      .skew_i          (skew),
      .mode_busy_i     (mode_busy),
      .err_i           (err_log),
      .escalate_i      (escalate),
      .events_i        (events),
      .drain_held_i    (drain_held),
      .rollback_i      (rollback),
      .target_i        (target),
      .open_epoch_i    (open_epoch),
      .epochs_i        (cb_used),
      .bank_pwr_i      (bank_pwr),
      .selftest_start_o(selftest_start),
      .selftest_busy_i (selftest_busy),
      .selftest_fail_i (selftest_fail),
      .bus_err_irq_o   (bus_err_irq),
      .check_clk_en_o  (check_clk_en),
      .fault_o         (fault_o)
  );

  // ---------------------------------------------------------------------------
  // Rollback sequencer
  // ---------------------------------------------------------------------------

  // A core's data request held by ready low does not count toward ACK_TIMEOUT
  assign core_held   = core_dreq_valid & ~core_dreq_ready;
  assign lead_retire = core_retire[0][0].valid || core_retire[0][1].valid;
  assign lead_run    = !core_halt_ack[0];

  kun_rollback_seq #(
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_rollback_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .start_i         (start),
      .err_i           (err_src[NUM_ERR_SRC-2:0]),
      .verified_i      (verified),
      .mode_switch_i   (mode_switch),
      .replay_pending_i(replay_pending),
      .mode_o          (mode),
      .skew_o          (skew),
      .mode_busy_o     (mode_busy),
      .core_restore_o  (core_restore),
      .core_halt_ack_i (core_halt_ack),
      .core_inv_ack_i  (core_inv_ack),
      .bus_rd_idle_i   (bus_rd_idle),
      .bus_wr_idle_i   (bus_wr_idle),
      .core_held_i     (core_held),
      .lead_retire_i   (lead_retire),
      .sb_empty_i      (sb_empty),
      .all_verified_i  (all_verified),
      .io_idle_i       (io_idle),
      .target_i        (target),
      .shadow_pc_i     (shadow_pc),
      .rest_wr_i       (rest_wr),
      .restore_done_i  (restore_done),
      .restore_start_o (restore_start),
      .shadow_init_o   (shadow_init),
      .freeze_o        (freeze),
      .squash_o        (squash),
      .flush_o         (flush),
      .quiesce_o       (quiesce),
      .policy_stop_o   (policy_stop),
      .resumed_o       (resumed),
      .rollback_o      (rollback),
      .read_stop_o     (read_stop),
      .rollback_start_o(rollback_start),
      .wake_all_o      (wake_all),
      .count_load_o    (count_load),
      .epoch_entry_o   (epoch_entry),
      .close_req_o     (seq_close_req),
      .close_ack_i     (close_ack),
      .escalate_o      (escalate),
      .retry_spent_o   (retry_spent),
      .err_o           (err_src[ERR_SRC_SEQ])
  );

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------

  kun_ingress #(
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_ingress (
      .clk_i                 (clk_i),
      .clk_check_i           (clk_check),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .mode_i                (mode),
      .skew_i                (skew),
      .flush_i               (flush),
      .rollback_i            (rollback),
      .slot_free_i           (slot_free),
      .slot_ready_i          (slot_ready),
      .close_wait_i          (close_req),
      .core_retire_i         (core_retire),
      .core_dreq_valid_i     (core_dreq_valid),
      .core_dreq_ready_o     (core_dreq_ready),
      .core_dreq_i           (core_dreq),
      .core_drsp_o           (core_drsp),
      .core_freq_valid_i     (core_freq_valid),
      .core_freq_ready_o     (core_freq_ready),
      .core_freq_i           (core_freq),
      .core_frsp_o           (core_frsp),
      .core_halt_ack_i       (core_halt_ack),
      .core_irq_o            (core_irq),
      .irq_sync_i            (irq_sync),
      .bus_err_irq_i         (bus_err_irq),
      .lead_irq_i            (lead_irq),
      .split_dreq_valid_o    (split_dreq_valid),
      .split_dreq_ready_i    (split_dreq_ready),
      .split_dreq_o          (split_dreq),
      .split_drsp_i          (split_drsp),
      .fetch_valid_o         (fetch_valid),
      .fetch_ready_i         (fetch_ready),
      .fetch_req_o           (fetch_req),
      .fetch_rsp_i           (fetch_rsp),
      .st_valid_o            (st_valid),
      .st_ready_i            (st_ready),
      .st_hold_i             (st_hold),
      .st_req_o              (st_req),
      .st_device_o           (st_device),
      .ld_valid_o            (ld_valid),
      .ld_ready_i            (ld_ready),
      .ld_req_o              (ld_req),
      .ld_rsp_i              (ld_rsp),
      .chk_valid_o           (chk_in_valid),
      .chk_ready_i           (chk_in_ready),
      .chk_req_o             (chk_in_req),
      .chk_device_o          (chk_in_device),
      .chk_rsp_i             (chk_out_rsp),
      .chk_rsp_ready_o       (chk_out_ready),
      .cmp_lead_dreq_valid_o (cmp_lead_dreq_valid),
      .cmp_lead_dreq_o       (cmp_lead_dreq),
      .cmp_lead_dreq_device_o(cmp_lead_dreq_device),
      .cmp_trail_dreq_valid_o(cmp_trail_dreq_valid),
      .cmp_trail_dreq_o      (cmp_trail_dreq),
      .cmp_lead_freq_valid_o (cmp_lead_freq_valid),
      .cmp_lead_freq_o       (cmp_lead_freq),
      .cmp_trail_freq_valid_o(cmp_trail_freq_valid),
      .cmp_trail_freq_o      (cmp_trail_freq),
      .lead_rec_o            (lead_rec),
      .trail_rec_o           (trail_rec),
      .stall_o               (lead_stall)
  );

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------

  kun_compare u_compare (
      .clk_i             (clk_check),
      .rst_ni            (rst_n),
      .mode_i            (mode),
      .flush_i           (flush),
      .count_load_i      (count_load),
      .target_i          (target),
      .lead_dreq_valid_i (cmp_lead_dreq_valid),
      .lead_dreq_i       (cmp_lead_dreq),
      .lead_dreq_device_i(cmp_lead_dreq_device),
      .trail_dreq_valid_i(cmp_trail_dreq_valid),
      .trail_dreq_i      (cmp_trail_dreq),
      .lead_freq_valid_i (cmp_lead_freq_valid),
      .lead_freq_i       (cmp_lead_freq),
      .trail_freq_valid_i(cmp_trail_freq_valid),
      .trail_freq_i      (cmp_trail_freq),
      .selftest_start_i  (selftest_start),
      .selftest_busy_o   (selftest_busy),
      .selftest_fail_o   (selftest_fail),
      .store_seq_o       (cmp_store_seq),
      .drain_ok_o        (drain_cmp_ok),
      .err_o             (err_src[ERR_SRC_COMPARE])
  );

  // ---------------------------------------------------------------------------
  // Policy
  // ---------------------------------------------------------------------------

  assign slot_free        = (cb_used < (SLOT_W + 1)'(NUM_SLOTS));

  // Drain points and the lockstep exit both ask for a close at the current
  // count. They never overlap, because the exit halts the cores first.
  assign policy_close_req = close_req || seq_close_req;
  assign st_take          = st_valid && st_ready;

  kun_policy u_policy (
      .clk_i        (clk_check),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .mode_i       (mode),
      .stop_i       (policy_stop),
      .resumed_i    (resumed),
      .target_i     (target),
      .count_load_i (count_load),
      .close_after_i(close_after),
      .rec_i        (lead_rec),
      .rec_o        (epoch_rec),
      .rec_epoch_o  (epoch_rec_epoch),
      .boundary_o   (boundary),
      .slot_ready_i (slot_ready),
      .cb_used_i    (cb_used),
      .sb_used_i    (sb_used),
      .close_req_i  (policy_close_req),
      .close_ack_o  (close_ack),
      .wake_warn_o  (wake_warn),
      .store_take_i (st_take),
      .store_hold_o (st_hold)
  );

  // ---------------------------------------------------------------------------
  // Signature
  // ---------------------------------------------------------------------------

  kun_signature u_signature (
      .clk_i        (clk_check),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .mode_i       (mode),
      .flush_i      (flush),
      .count_load_i (count_load),
      .target_i     (target),
      .lead_rec_i   (lead_rec),
      .trail_rec_i  (trail_rec),
      .boundary_i   (boundary),
      .lead_count_o (),
      .trail_count_o(),
      .result_o     (sig_result),
      .err_o        (err_src[ERR_SRC_SIG])
  );

  // ---------------------------------------------------------------------------
  // Shadow
  // ---------------------------------------------------------------------------

  kun_shadow #(
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_shadow (
      .clk_i          (clk_check),
      .rst_ni         (rst_n),
      .mode_i         (mode),
      .rec_i          (epoch_rec),
      .rec_epoch_i    (epoch_rec_epoch),
      .undo_wr_o      (undo_wr),
      .rd_idx_i       (shadow_rd_idx),
      .rd_code_o      (shadow_rd_code),
      .wr_i           (rest_wr),
      .init_i         (shadow_init),
      .entry_pc_i     (cfg.lock_entry_pc),
      .pc_load_i      (count_load),
      .pc_i           (target.start_pc),
      .pc_o           (shadow_pc),
      .err_o          (err_src[ERR_SRC_SHADOW]),
      .ecc_corrected_o(shadow_ecc_corrected)
  );

  // ---------------------------------------------------------------------------
  // Checkpoint
  // ---------------------------------------------------------------------------

  kun_checkpoint #(
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_checkpoint (
      .clk_i           (clk_check),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .mode_i          (mode),
      .entry_i         (epoch_entry),
      .boundary_i      (boundary),
      .rec_i           (epoch_rec),
      .rec_epoch_i     (epoch_rec_epoch),
      .lead_run_i      (lead_run),
      .undo_wr_i       (undo_wr),
      .sig_result_i    (sig_result),
      .store_seq_i     (cmp_store_seq),
      .taken_seq_i     (sb_taken_seq),
      .freeze_i        (freeze),
      .wake_warn_i     (wake_warn),
      .wake_all_i      (wake_all),
      .slot_ready_o    (slot_ready),
      .mode_switch_o   (mode_switch),
      .used_o          (cb_used),
      .verified_o      (verified),
      .all_verified_o  (all_verified),
      .target_o        (target),
      .open_epoch_o    (open_epoch),
      .restore_start_i (restore_start),
      .restore_done_o  (restore_done),
      .shadow_rd_idx_o (shadow_rd_idx),
      .shadow_rd_code_i(shadow_rd_code),
      .rest_wr_o       (rest_wr),
      .bank_pwr_o      (bank_pwr),
      .bank_supply_o   (bank_supply),
      .err_o           (err_src[ERR_SRC_CKPT]),
      .ecc_corrected_o (ckpt_ecc_corrected)
  );

  // The supply registers of the RAM wrappers, without logic
  assign undo_pwr_o = bank_supply;

  // ---------------------------------------------------------------------------
  // Store buffer
  // ---------------------------------------------------------------------------

  kun_store_buffer #(
      .DEPTH(SB_ENTRIES),
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_store_buffer (
      .clk_i           (clk_check),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .mode_i          (mode),
      .st_valid_i      (st_valid),
      .st_ready_o      (st_ready),
      .st_req_i        (st_req),
      .st_device_i     (st_device),
      .ld_valid_i      (ld_valid),
      .ld_ready_o      (ld_ready),
      .ld_req_i        (ld_req),
      .ld_rsp_o        (ld_rsp),
      .bus_ld_valid_o  (bus_ld_valid),
      .bus_ld_ready_i  (bus_ld_ready),
      .bus_ld_req_o    (bus_ld_req),
      .bus_ld_rsp_i    (bus_ld_rsp),
      .wr_burst_valid_o(wr_burst_valid),
      .wr_burst_ready_i(wr_burst_ready),
      .wr_burst_o      (wr_burst),
      .wr_beat_valid_o (wr_beat_valid),
      .wr_beat_ready_i (wr_beat_ready),
      .wr_beat_o       (wr_beat),
      .wr_done_i       (wr_done),
      .boundary_i      (boundary),
      .verified_i      (verified),
      .squash_i        (squash),
      .flush_i         (flush),
      .read_stop_i     (read_stop),
      .count_load_i    (count_load),
      .target_i        (target),
      .wait_i          (sb_wait),
      .wait_clear_o    (sb_wait_clear),
      .used_o          (sb_used),
      .taken_seq_o     (sb_taken_seq),
      .empty_o         (sb_empty),
      .err_o           (err_src[ERR_SRC_SB]),
      .ecc_corrected_o (sb_ecc_corrected),
      .verified_wait_o (sb_verified_wait)
  );

  // ---------------------------------------------------------------------------
  // Device accesses, drain points and interrupts
  // ---------------------------------------------------------------------------

  kun_io u_io (
      .clk_i           (clk_i),
      .clk_check_i     (clk_check),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .mode_i          (mode),
      .req_valid_i     (chk_in_valid),
      .req_ready_o     (chk_in_ready),
      .req_i           (chk_in_req),
      .req_device_i    (chk_in_device),
      .rsp_o           (chk_out_rsp),
      .rsp_ready_i     (chk_out_ready),
      .rec_i           (epoch_rec),
      .close_req_o     (close_req),
      .close_ack_i     (close_ack),
      .close_after_o   (close_after),
      .all_verified_i  (all_verified),
      .verified_i      (verified),
      .sb_wait_o       (sb_wait),
      .sb_wait_clear_i (sb_wait_clear),
      .drain_ok_i      (drain_cmp_ok),
      .chk_valid_o     (chk_valid),
      .chk_ready_i     (chk_ready),
      .chk_req_o       (chk_req),
      .chk_rsp_i       (chk_rsp),
      .chk_drop_i      (chk_drop),
      .quiesce_i       (quiesce),
      .read_stop_i     (read_stop),
      .squash_i        (squash),
      .resumed_i       (resumed),
      .escalate_i      (escalate),
      .idle_o          (io_idle),
      .replay_hit_o    (replay_hit),
      .replay_pending_o(replay_pending),
      .irq_sync_i      (irq_sync[0]),
      .bus_err_irq_i   (bus_err_irq),
      .lead_irq_o      (lead_irq),
      .err_o           (err_src[ERR_SRC_IO])
  );

  // ---------------------------------------------------------------------------
  // Bus
  // ---------------------------------------------------------------------------

  kun_bus #(
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_bus (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .mode_i           (mode),
      .read_stop_i      (read_stop),
      .fetch_valid_i    (fetch_valid),
      .fetch_ready_o    (fetch_ready),
      .fetch_req_i      (fetch_req),
      .fetch_rsp_o      (fetch_rsp),
      .dreq_valid_i     (split_dreq_valid),
      .dreq_ready_o     (split_dreq_ready),
      .dreq_i           (split_dreq),
      .drsp_o           (split_drsp),
      .ld_valid_i       (bus_ld_valid),
      .ld_ready_o       (bus_ld_ready),
      .ld_req_i         (bus_ld_req),
      .ld_rsp_o         (bus_ld_rsp),
      .wr_burst_valid_i (wr_burst_valid),
      .wr_burst_ready_o (wr_burst_ready),
      .wr_burst_i       (wr_burst),
      .wr_beat_valid_i  (wr_beat_valid),
      .wr_beat_ready_o  (wr_beat_ready),
      .wr_beat_i        (wr_beat),
      .wr_done_o        (wr_done),
      .chk_valid_i      (chk_valid),
      .chk_ready_o      (chk_ready),
      .chk_req_i        (chk_req),
      .chk_rsp_o        (chk_rsp),
      .chk_drop_o       (chk_drop),
      .rd_idle_o        (bus_rd_idle),
      .wr_idle_o        (bus_wr_idle),
      .wr_soc_hold_o    (bus_wr_soc_hold),
      .wr_limit_o       (bus_wr_limit),
      .err_o            (err_src[ERR_SRC_BUS]),
      .m0f_axi_arid_o   (m0f_axi_arid_o),
      .m0f_axi_araddr_o (m0f_axi_araddr_o),
      .m0f_axi_arlen_o  (m0f_axi_arlen_o),
      .m0f_axi_arsize_o (m0f_axi_arsize_o),
      .m0f_axi_arburst_o(m0f_axi_arburst_o),
      .m0f_axi_arlock_o (m0f_axi_arlock_o),
      .m0f_axi_arcache_o(m0f_axi_arcache_o),
      .m0f_axi_arprot_o (m0f_axi_arprot_o),
      .m0f_axi_arqos_o  (m0f_axi_arqos_o),
      .m0f_axi_arvalid_o(m0f_axi_arvalid_o),
      .m0f_axi_arready_i(m0f_axi_arready_i),
      .m0f_axi_rid_i    (m0f_axi_rid_i),
      .m0f_axi_rdata_i  (m0f_axi_rdata_i),
      .m0f_axi_rresp_i  (m0f_axi_rresp_i),
      .m0f_axi_rlast_i  (m0f_axi_rlast_i),
      .m0f_axi_rvalid_i (m0f_axi_rvalid_i),
      .m0f_axi_rready_o (m0f_axi_rready_o),
      .m0d_axi_awid_o   (m0d_axi_awid_o),
      .m0d_axi_awaddr_o (m0d_axi_awaddr_o),
      .m0d_axi_awlen_o  (m0d_axi_awlen_o),
      .m0d_axi_awsize_o (m0d_axi_awsize_o),
      .m0d_axi_awburst_o(m0d_axi_awburst_o),
      .m0d_axi_awlock_o (m0d_axi_awlock_o),
      .m0d_axi_awcache_o(m0d_axi_awcache_o),
      .m0d_axi_awprot_o (m0d_axi_awprot_o),
      .m0d_axi_awqos_o  (m0d_axi_awqos_o),
      .m0d_axi_awvalid_o(m0d_axi_awvalid_o),
      .m0d_axi_awready_i(m0d_axi_awready_i),
      .m0d_axi_wdata_o  (m0d_axi_wdata_o),
      .m0d_axi_wstrb_o  (m0d_axi_wstrb_o),
      .m0d_axi_wlast_o  (m0d_axi_wlast_o),
      .m0d_axi_wvalid_o (m0d_axi_wvalid_o),
      .m0d_axi_wready_i (m0d_axi_wready_i),
      .m0d_axi_bid_i    (m0d_axi_bid_i),
      .m0d_axi_bresp_i  (m0d_axi_bresp_i),
      .m0d_axi_bvalid_i (m0d_axi_bvalid_i),
      .m0d_axi_bready_o (m0d_axi_bready_o),
      .m0d_axi_arid_o   (m0d_axi_arid_o),
      .m0d_axi_araddr_o (m0d_axi_araddr_o),
      .m0d_axi_arlen_o  (m0d_axi_arlen_o),
      .m0d_axi_arsize_o (m0d_axi_arsize_o),
      .m0d_axi_arburst_o(m0d_axi_arburst_o),
      .m0d_axi_arlock_o (m0d_axi_arlock_o),
      .m0d_axi_arcache_o(m0d_axi_arcache_o),
      .m0d_axi_arprot_o (m0d_axi_arprot_o),
      .m0d_axi_arqos_o  (m0d_axi_arqos_o),
      .m0d_axi_arvalid_o(m0d_axi_arvalid_o),
      .m0d_axi_arready_i(m0d_axi_arready_i),
      .m0d_axi_rid_i    (m0d_axi_rid_i),
      .m0d_axi_rdata_i  (m0d_axi_rdata_i),
      .m0d_axi_rresp_i  (m0d_axi_rresp_i),
      .m0d_axi_rlast_i  (m0d_axi_rlast_i),
      .m0d_axi_rvalid_i (m0d_axi_rvalid_i),
      .m0d_axi_rready_o (m0d_axi_rready_o),
      .m1f_axi_arid_o   (m1f_axi_arid_o),
      .m1f_axi_araddr_o (m1f_axi_araddr_o),
      .m1f_axi_arlen_o  (m1f_axi_arlen_o),
      .m1f_axi_arsize_o (m1f_axi_arsize_o),
      .m1f_axi_arburst_o(m1f_axi_arburst_o),
      .m1f_axi_arlock_o (m1f_axi_arlock_o),
      .m1f_axi_arcache_o(m1f_axi_arcache_o),
      .m1f_axi_arprot_o (m1f_axi_arprot_o),
      .m1f_axi_arqos_o  (m1f_axi_arqos_o),
      .m1f_axi_arvalid_o(m1f_axi_arvalid_o),
      .m1f_axi_arready_i(m1f_axi_arready_i),
      .m1f_axi_rid_i    (m1f_axi_rid_i),
      .m1f_axi_rdata_i  (m1f_axi_rdata_i),
      .m1f_axi_rresp_i  (m1f_axi_rresp_i),
      .m1f_axi_rlast_i  (m1f_axi_rlast_i),
      .m1f_axi_rvalid_i (m1f_axi_rvalid_i),
      .m1f_axi_rready_o (m1f_axi_rready_o),
      .m1d_axi_awid_o   (m1d_axi_awid_o),
      .m1d_axi_awaddr_o (m1d_axi_awaddr_o),
      .m1d_axi_awlen_o  (m1d_axi_awlen_o),
      .m1d_axi_awsize_o (m1d_axi_awsize_o),
      .m1d_axi_awburst_o(m1d_axi_awburst_o),
      .m1d_axi_awlock_o (m1d_axi_awlock_o),
      .m1d_axi_awcache_o(m1d_axi_awcache_o),
      .m1d_axi_awprot_o (m1d_axi_awprot_o),
      .m1d_axi_awqos_o  (m1d_axi_awqos_o),
      .m1d_axi_awvalid_o(m1d_axi_awvalid_o),
      .m1d_axi_awready_i(m1d_axi_awready_i),
      .m1d_axi_wdata_o  (m1d_axi_wdata_o),
      .m1d_axi_wstrb_o  (m1d_axi_wstrb_o),
      .m1d_axi_wlast_o  (m1d_axi_wlast_o),
      .m1d_axi_wvalid_o (m1d_axi_wvalid_o),
      .m1d_axi_wready_i (m1d_axi_wready_i),
      .m1d_axi_bid_i    (m1d_axi_bid_i),
      .m1d_axi_bresp_i  (m1d_axi_bresp_i),
      .m1d_axi_bvalid_i (m1d_axi_bvalid_i),
      .m1d_axi_bready_o (m1d_axi_bready_o),
      .m1d_axi_arid_o   (m1d_axi_arid_o),
      .m1d_axi_araddr_o (m1d_axi_araddr_o),
      .m1d_axi_arlen_o  (m1d_axi_arlen_o),
      .m1d_axi_arsize_o (m1d_axi_arsize_o),
      .m1d_axi_arburst_o(m1d_axi_arburst_o),
      .m1d_axi_arlock_o (m1d_axi_arlock_o),
      .m1d_axi_arcache_o(m1d_axi_arcache_o),
      .m1d_axi_arprot_o (m1d_axi_arprot_o),
      .m1d_axi_arqos_o  (m1d_axi_arqos_o),
      .m1d_axi_arvalid_o(m1d_axi_arvalid_o),
      .m1d_axi_arready_i(m1d_axi_arready_i),
      .m1d_axi_rid_i    (m1d_axi_rid_i),
      .m1d_axi_rdata_i  (m1d_axi_rdata_i),
      .m1d_axi_rresp_i  (m1d_axi_rresp_i),
      .m1d_axi_rlast_i  (m1d_axi_rlast_i),
      .m1d_axi_rvalid_i (m1d_axi_rvalid_i),
      .m1d_axi_rready_o (m1d_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // Error log view
  // ---------------------------------------------------------------------------

  // A mismatch found with the retry count spent escalates, and the first-error
  // log must name the retry limit, reported by the sequencer, rather than the
  // mismatch. The sequencer's own report of it comes three cycles after
  // detection, too late for the log.
  always_comb begin
    logic limit_logged;
    err_log      = err_src;
    limit_logged = 1'b0;
    for (int src = 0; src < NUM_ERR_SRC - 1; src++) begin
      if (retry_spent && err_src[src].valid &&
          (err_src[src].cause inside {ERR_REQ_FETCH, ERR_REQ_DATA, ERR_CRC, ERR_WATCHDOG,
                                      ERR_REPLAY})) begin
        err_log[src].valid = 1'b0;
        if (!limit_logged) begin
          err_log[ERR_SRC_SEQ]       = err_src[src];
          err_log[ERR_SRC_SEQ].cause = ERR_RETRY_LIMIT;
          limit_logged               = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event strobes for the counters
  // ---------------------------------------------------------------------------

  always_comb begin
    events                = '0;
    events.epoch_verified = verified.valid;
    events.rollback       = rollback_start;
    events.escalate       = escalate;
    events.replay_hit     = replay_hit;
    events.ecc_corrected  = |{sb_ecc_corrected, shadow_ecc_corrected, ckpt_ecc_corrected};
    // Scan test mode holds the gate open, so no cycle counts as gated then
    events.check_gated    = !check_clk_en && !test_mode_i;
    for (int src = 0; src < NUM_ERR_SRC; src++) begin
      if (err_src[src].valid && (err_src[src].cause inside {ERR_REQ_FETCH, ERR_REQ_DATA, ERR_CRC,
                                                             ERR_WATCHDOG, ERR_REPLAY})) begin
        events.mismatch = 1'b1;
      end
    end

    // Control charges a stall during a mode change to the mode change
    events.stall = lead_stall;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      events.bank_active[slot] = (bank_pwr[slot] == PWR_ACTIVE);
    end
  end

  // Drain held by the SoC, from flags registered in the bus and store buffer
  assign drain_held = bus_wr_soc_hold || (bus_wr_limit && sb_verified_wait);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(fault_pair_complementary, fault_o[1] ^ fault_o[0], clk_i, rst_n)

  // The banks fall to off on the edge after the change to split mode
  `KUN_ASSERT(undo_off_in_split, ((mode == MODE_SPLIT) && $past(mode == MODE_SPLIT)
                                 ) |-> (undo_pwr_o == {NUM_SLOTS{PWR_OFF}}), clk_i, rst_n)

  // Sizes. St must reach 1 with room for the 16 stores held outside the
  // buffer, the mirrors need minstret and mcycle in the shadow, and the write
  // table keeps one place for the atomic engine.
  `KUN_ASSERT_INIT(sb_entries_legal, (SB_ENTRIES == 2 ** $clog2(SB_ENTRIES)
                   ) && (SB_ENTRIES > SB_HELD_STORES) && (SB_ENTRIES <= SB_DEPTH))
  `KUN_ASSERT_INIT(shadow_csrs_legal, (SHADOW_CSRS >= 3) && (SHADOW_CSRS <= NUM_CSR))
  `KUN_ASSERT_INIT(axi_outstanding_legal,
                   (AXI_OUTSTANDING >= 2) && (AXI_OUTSTANDING <= AXI_MAX_OUTSTAND))

endmodule
