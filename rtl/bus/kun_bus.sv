// =============================================================================
// kun_bus.sv
// AXI4 fetch and data masters for both sets
// =============================================================================

module kun_bus
  import kun_pkg::*;
#(
    parameter int unsigned AXI_OUTSTANDING = AXI_MAX_OUTSTAND
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the device ranges are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kun_cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kun_mode_e                      mode_i,
    input  logic                           read_stop_i,
    // Fetch, both sets
    input  logic          [ NUM_CORES-1:0] fetch_valid_i,
    output logic          [ NUM_CORES-1:0] fetch_ready_o,
    input  kun_freq_t     [ NUM_CORES-1:0] fetch_req_i,
    output kun_frsp_t     [ NUM_CORES-1:0] fetch_rsp_o,
    // Split-mode data, both sets
    input  logic          [ NUM_CORES-1:0] dreq_valid_i,
    output logic          [ NUM_CORES-1:0] dreq_ready_o,
    input  kun_dreq_t     [ NUM_CORES-1:0] dreq_i,
    output kun_drsp_t     [ NUM_CORES-1:0] drsp_o,
    // Lockstep sources on set 0
    input  logic                           ld_valid_i,
    output logic                           ld_ready_o,
    input  kun_ld_req_t                    ld_req_i,
    output kun_ld_rsp_t                    ld_rsp_o,
    input  logic                           wr_burst_valid_i,
    output logic                           wr_burst_ready_o,
    input  kun_wr_burst_t                  wr_burst_i,
    input  logic                           wr_beat_valid_i,
    output logic                           wr_beat_ready_o,
    input  kun_wr_beat_t                   wr_beat_i,
    output kun_wr_done_t                   wr_done_o,
    input  logic                           chk_valid_i,
    output logic                           chk_ready_o,
    input  kun_chk_req_t                   chk_req_i,
    output kun_chk_rsp_t                   chk_rsp_o,
    output logic                           chk_drop_o,
    // Status
    output logic          [ NUM_CORES-1:0] rd_idle_o,
    output logic          [ NUM_CORES-1:0] wr_idle_o,
    output logic                           wr_soc_hold_o,
    output logic                           wr_limit_o,
    output kun_err_t                       err_o,
    // AXI masters
    output logic          [  AXI_ID_W-1:0] m0f_axi_arid_o,
    output logic          [AXI_ADDR_W-1:0] m0f_axi_araddr_o,
    output logic          [ AXI_LEN_W-1:0] m0f_axi_arlen_o,
    output logic          [           2:0] m0f_axi_arsize_o,
    output logic          [           1:0] m0f_axi_arburst_o,
    output logic                           m0f_axi_arlock_o,
    output logic          [           3:0] m0f_axi_arcache_o,
    output logic          [           2:0] m0f_axi_arprot_o,
    output logic          [           3:0] m0f_axi_arqos_o,
    output logic                           m0f_axi_arvalid_o,
    input  logic                           m0f_axi_arready_i,
    input  logic          [  AXI_ID_W-1:0] m0f_axi_rid_i,
    input  logic          [AXI_DATA_W-1:0] m0f_axi_rdata_i,
    input  logic          [           1:0] m0f_axi_rresp_i,
    input  logic                           m0f_axi_rlast_i,
    input  logic                           m0f_axi_rvalid_i,
    output logic                           m0f_axi_rready_o,
    output logic          [  AXI_ID_W-1:0] m0d_axi_awid_o,
    output logic          [AXI_ADDR_W-1:0] m0d_axi_awaddr_o,
    output logic          [ AXI_LEN_W-1:0] m0d_axi_awlen_o,
    output logic          [           2:0] m0d_axi_awsize_o,
    output logic          [           1:0] m0d_axi_awburst_o,
    output logic                           m0d_axi_awlock_o,
    output logic          [           3:0] m0d_axi_awcache_o,
    output logic          [           2:0] m0d_axi_awprot_o,
    output logic          [           3:0] m0d_axi_awqos_o,
    output logic                           m0d_axi_awvalid_o,
    input  logic                           m0d_axi_awready_i,
    output logic          [AXI_DATA_W-1:0] m0d_axi_wdata_o,
    output logic          [AXI_STRB_W-1:0] m0d_axi_wstrb_o,
    output logic                           m0d_axi_wlast_o,
    output logic                           m0d_axi_wvalid_o,
    input  logic                           m0d_axi_wready_i,
    input  logic          [  AXI_ID_W-1:0] m0d_axi_bid_i,
    input  logic          [           1:0] m0d_axi_bresp_i,
    input  logic                           m0d_axi_bvalid_i,
    output logic                           m0d_axi_bready_o,
    output logic          [  AXI_ID_W-1:0] m0d_axi_arid_o,
    output logic          [AXI_ADDR_W-1:0] m0d_axi_araddr_o,
    output logic          [ AXI_LEN_W-1:0] m0d_axi_arlen_o,
    output logic          [           2:0] m0d_axi_arsize_o,
    output logic          [           1:0] m0d_axi_arburst_o,
    output logic                           m0d_axi_arlock_o,
    output logic          [           3:0] m0d_axi_arcache_o,
    output logic          [           2:0] m0d_axi_arprot_o,
    output logic          [           3:0] m0d_axi_arqos_o,
    output logic                           m0d_axi_arvalid_o,
    input  logic                           m0d_axi_arready_i,
    input  logic          [  AXI_ID_W-1:0] m0d_axi_rid_i,
    input  logic          [AXI_DATA_W-1:0] m0d_axi_rdata_i,
    input  logic          [           1:0] m0d_axi_rresp_i,
    input  logic                           m0d_axi_rlast_i,
    input  logic                           m0d_axi_rvalid_i,
    output logic                           m0d_axi_rready_o,
    output logic          [  AXI_ID_W-1:0] m1f_axi_arid_o,
    output logic          [AXI_ADDR_W-1:0] m1f_axi_araddr_o,
    output logic          [ AXI_LEN_W-1:0] m1f_axi_arlen_o,
    output logic          [           2:0] m1f_axi_arsize_o,
    output logic          [           1:0] m1f_axi_arburst_o,
    output logic                           m1f_axi_arlock_o,
    output logic          [           3:0] m1f_axi_arcache_o,
    output logic          [           2:0] m1f_axi_arprot_o,
    output logic          [           3:0] m1f_axi_arqos_o,
    output logic                           m1f_axi_arvalid_o,
    input  logic                           m1f_axi_arready_i,
    input  logic          [  AXI_ID_W-1:0] m1f_axi_rid_i,
    input  logic          [AXI_DATA_W-1:0] m1f_axi_rdata_i,
    input  logic          [           1:0] m1f_axi_rresp_i,
    input  logic                           m1f_axi_rlast_i,
    input  logic                           m1f_axi_rvalid_i,
    output logic                           m1f_axi_rready_o,
    output logic          [  AXI_ID_W-1:0] m1d_axi_awid_o,
    output logic          [AXI_ADDR_W-1:0] m1d_axi_awaddr_o,
    output logic          [ AXI_LEN_W-1:0] m1d_axi_awlen_o,
    output logic          [           2:0] m1d_axi_awsize_o,
    output logic          [           1:0] m1d_axi_awburst_o,
    output logic                           m1d_axi_awlock_o,
    output logic          [           3:0] m1d_axi_awcache_o,
    output logic          [           2:0] m1d_axi_awprot_o,
    output logic          [           3:0] m1d_axi_awqos_o,
    output logic                           m1d_axi_awvalid_o,
    input  logic                           m1d_axi_awready_i,
    output logic          [AXI_DATA_W-1:0] m1d_axi_wdata_o,
    output logic          [AXI_STRB_W-1:0] m1d_axi_wstrb_o,
    output logic                           m1d_axi_wlast_o,
    output logic                           m1d_axi_wvalid_o,
    input  logic                           m1d_axi_wready_i,
    input  logic          [  AXI_ID_W-1:0] m1d_axi_bid_i,
    input  logic          [           1:0] m1d_axi_bresp_i,
    input  logic                           m1d_axi_bvalid_i,
    output logic                           m1d_axi_bready_o,
    output logic          [  AXI_ID_W-1:0] m1d_axi_arid_o,
    output logic          [AXI_ADDR_W-1:0] m1d_axi_araddr_o,
    output logic          [ AXI_LEN_W-1:0] m1d_axi_arlen_o,
    output logic          [           2:0] m1d_axi_arsize_o,
    output logic          [           1:0] m1d_axi_arburst_o,
    output logic                           m1d_axi_arlock_o,
    output logic          [           3:0] m1d_axi_arcache_o,
    output logic          [           2:0] m1d_axi_arprot_o,
    output logic          [           3:0] m1d_axi_arqos_o,
    output logic                           m1d_axi_arvalid_o,
    input  logic                           m1d_axi_arready_i,
    input  logic          [  AXI_ID_W-1:0] m1d_axi_rid_i,
    input  logic          [AXI_DATA_W-1:0] m1d_axi_rdata_i,
    input  logic          [           1:0] m1d_axi_rresp_i,
    input  logic                           m1d_axi_rlast_i,
    input  logic                           m1d_axi_rvalid_i,
    output logic                           m1d_axi_rready_o
);

  `include "kun_assert.svh"

  logic                         split;
  logic                         split_q;
  logic                         lock;
  logic                         lock_q;
  kun_mode_e                    mode_q;
  logic                         mode_change;
  logic                         set0_resv_clear;
  logic         [NUM_CORES-1:0] fetch_idle;
  logic         [NUM_CORES-1:0] data_rd_idle;
  logic         [NUM_CORES-1:0] data_wr_idle;
  kun_err_t     [NUM_CORES-1:0] set_err;
  logic         [NUM_CORES-1:0] set_err_ready;
  logic                         err_valid_q;
  kun_err_t                     err_q;
  kun_err_t                     err_d;
  logic                         fetch0_refused;
  logic         [  PADDR_W-1:0] fetch0_refused_addr;
  kun_err_t                     refused_err;

  // Set 1 has no lockstep sources, so these outputs are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  kun_ld_rsp_t                  set1_ld_rsp;
  kun_wr_done_t                 set1_wr_done;
  kun_chk_rsp_t                 set1_chk_rsp;
  logic                         set1_ld_ready;
  logic                         set1_wr_burst_ready;
  logic                         set1_wr_beat_ready;
  logic                         set1_chk_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The mode is registered here to keep the control unit's decode off the
  // bus paths. It only changes at a drained boundary, so the extra cycle is
  // never seen by traffic, and neither mode is active in the first cycle after
  // reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= 1'b0;
      lock_q  <= 1'b0;
      mode_q  <= MODE_SPLIT;
    end else begin
      split_q <= mode_i == MODE_SPLIT;
      lock_q  <= mode_i != MODE_SPLIT;
      mode_q  <= mode_i;
    end
  end

  assign split = split_q;
  assign lock = lock_q;

  // Every mode change drops the local reservations of both sets. The read
  // stop drops that of set 0 too, so a rollback leaves none.
  assign mode_change = mode_i != mode_q;
  assign set0_resv_clear = mode_change || read_stop_i;

  // ---------------------------------------------------------------------------
  // Fetch masters
  // ---------------------------------------------------------------------------

  kun_bus_fetch #(
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_fetch0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (1'b1),
      .check_i       (lock),
      .stop_i        (read_stop_i),
      .dev_enable_i  (cfg_i.dev_enable),
      .dev_base_i    (cfg_i.dev_base),
      .dev_limit_i   (cfg_i.dev_limit),
      .fetch_valid_i (fetch_valid_i[0]),
      .fetch_ready_o (fetch_ready_o[0]),
      .fetch_req_i   (fetch_req_i[0]),
      .refused_o     (fetch0_refused),
      .refused_addr_o(fetch0_refused_addr),
      .fetch_rsp_o   (fetch_rsp_o[0]),
      .idle_o        (fetch_idle[0]),
      .axi_arid_o    (m0f_axi_arid_o),
      .axi_araddr_o  (m0f_axi_araddr_o),
      .axi_arlen_o   (m0f_axi_arlen_o),
      .axi_arsize_o  (m0f_axi_arsize_o),
      .axi_arburst_o (m0f_axi_arburst_o),
      .axi_arlock_o  (m0f_axi_arlock_o),
      .axi_arcache_o (m0f_axi_arcache_o),
      .axi_arprot_o  (m0f_axi_arprot_o),
      .axi_arqos_o   (m0f_axi_arqos_o),
      .axi_arvalid_o (m0f_axi_arvalid_o),
      .axi_arready_i (m0f_axi_arready_i),
      .axi_rid_i     (m0f_axi_rid_i),
      .axi_rdata_i   (m0f_axi_rdata_i),
      .axi_rresp_i   (m0f_axi_rresp_i),
      .axi_rlast_i   (m0f_axi_rlast_i),
      .axi_rvalid_i  (m0f_axi_rvalid_i),
      .axi_rready_o  (m0f_axi_rready_o)
  );

  kun_bus_fetch #(
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_fetch1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (split),
      .check_i       (1'b0),
      .stop_i        (1'b0),
      .dev_enable_i  (cfg_i.dev_enable),
      .dev_base_i    (cfg_i.dev_base),
      .dev_limit_i   (cfg_i.dev_limit),
      .fetch_valid_i (fetch_valid_i[1]),
      .fetch_ready_o (fetch_ready_o[1]),
      .fetch_req_i   (fetch_req_i[1]),
      .refused_o     (),
      .refused_addr_o(),
      .fetch_rsp_o   (fetch_rsp_o[1]),
      .idle_o        (fetch_idle[1]),
      .axi_arid_o    (m1f_axi_arid_o),
      .axi_araddr_o  (m1f_axi_araddr_o),
      .axi_arlen_o   (m1f_axi_arlen_o),
      .axi_arsize_o  (m1f_axi_arsize_o),
      .axi_arburst_o (m1f_axi_arburst_o),
      .axi_arlock_o  (m1f_axi_arlock_o),
      .axi_arcache_o (m1f_axi_arcache_o),
      .axi_arprot_o  (m1f_axi_arprot_o),
      .axi_arqos_o   (m1f_axi_arqos_o),
      .axi_arvalid_o (m1f_axi_arvalid_o),
      .axi_arready_i (m1f_axi_arready_i),
      .axi_rid_i     (m1f_axi_rid_i),
      .axi_rdata_i   (m1f_axi_rdata_i),
      .axi_rresp_i   (m1f_axi_rresp_i),
      .axi_rlast_i   (m1f_axi_rlast_i),
      .axi_rvalid_i  (m1f_axi_rvalid_i),
      .axi_rready_o  (m1f_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // Data masters
  // ---------------------------------------------------------------------------

  kun_bus_data #(
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_data0 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .split_i         (split),
      .lock_i          (lock),
      .read_stop_i     (read_stop_i),
      .resv_clear_i    (set0_resv_clear),
      .dev_enable_i    (cfg_i.dev_enable),
      .dev_base_i      (cfg_i.dev_base),
      .dev_limit_i     (cfg_i.dev_limit),
      .dreq_valid_i    (dreq_valid_i[0]),
      .dreq_ready_o    (dreq_ready_o[0]),
      .dreq_i          (dreq_i[0]),
      .drsp_o          (drsp_o[0]),
      .ld_valid_i      (ld_valid_i),
      .ld_ready_o      (ld_ready_o),
      .ld_req_i        (ld_req_i),
      .ld_rsp_o        (ld_rsp_o),
      .wr_burst_valid_i(wr_burst_valid_i),
      .wr_burst_ready_o(wr_burst_ready_o),
      .wr_burst_i      (wr_burst_i),
      .wr_beat_valid_i (wr_beat_valid_i),
      .wr_beat_ready_o (wr_beat_ready_o),
      .wr_beat_i       (wr_beat_i),
      .wr_done_o       (wr_done_o),
      .chk_valid_i     (chk_valid_i),
      .chk_ready_o     (chk_ready_o),
      .chk_req_i       (chk_req_i),
      .chk_rsp_o       (chk_rsp_o),
      .chk_drop_o      (chk_drop_o),
      .rd_idle_o       (data_rd_idle[0]),
      .wr_idle_o       (data_wr_idle[0]),
      .wr_soc_hold_o   (wr_soc_hold_o),
      .wr_limit_o      (wr_limit_o),
      .err_o           (set_err[0]),
      .err_ready_i     (set_err_ready[0]),
      .axi_awid_o      (m0d_axi_awid_o),
      .axi_awaddr_o    (m0d_axi_awaddr_o),
      .axi_awlen_o     (m0d_axi_awlen_o),
      .axi_awsize_o    (m0d_axi_awsize_o),
      .axi_awburst_o   (m0d_axi_awburst_o),
      .axi_awlock_o    (m0d_axi_awlock_o),
      .axi_awcache_o   (m0d_axi_awcache_o),
      .axi_awprot_o    (m0d_axi_awprot_o),
      .axi_awqos_o     (m0d_axi_awqos_o),
      .axi_awvalid_o   (m0d_axi_awvalid_o),
      .axi_awready_i   (m0d_axi_awready_i),
      .axi_wdata_o     (m0d_axi_wdata_o),
      .axi_wstrb_o     (m0d_axi_wstrb_o),
      .axi_wlast_o     (m0d_axi_wlast_o),
      .axi_wvalid_o    (m0d_axi_wvalid_o),
      .axi_wready_i    (m0d_axi_wready_i),
      .axi_bid_i       (m0d_axi_bid_i),
      .axi_bresp_i     (m0d_axi_bresp_i),
      .axi_bvalid_i    (m0d_axi_bvalid_i),
      .axi_bready_o    (m0d_axi_bready_o),
      .axi_arid_o      (m0d_axi_arid_o),
      .axi_araddr_o    (m0d_axi_araddr_o),
      .axi_arlen_o     (m0d_axi_arlen_o),
      .axi_arsize_o    (m0d_axi_arsize_o),
      .axi_arburst_o   (m0d_axi_arburst_o),
      .axi_arlock_o    (m0d_axi_arlock_o),
      .axi_arcache_o   (m0d_axi_arcache_o),
      .axi_arprot_o    (m0d_axi_arprot_o),
      .axi_arqos_o     (m0d_axi_arqos_o),
      .axi_arvalid_o   (m0d_axi_arvalid_o),
      .axi_arready_i   (m0d_axi_arready_i),
      .axi_rid_i       (m0d_axi_rid_i),
      .axi_rdata_i     (m0d_axi_rdata_i),
      .axi_rresp_i     (m0d_axi_rresp_i),
      .axi_rlast_i     (m0d_axi_rlast_i),
      .axi_rvalid_i    (m0d_axi_rvalid_i),
      .axi_rready_o    (m0d_axi_rready_o)
  );

  kun_bus_data #(
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_data1 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .split_i         (split),
      .lock_i          (1'b0),
      .read_stop_i     (1'b0),
      .resv_clear_i    (mode_change),
      .dev_enable_i    (cfg_i.dev_enable),
      .dev_base_i      (cfg_i.dev_base),
      .dev_limit_i     (cfg_i.dev_limit),
      .dreq_valid_i    (dreq_valid_i[1]),
      .dreq_ready_o    (dreq_ready_o[1]),
      .dreq_i          (dreq_i[1]),
      .drsp_o          (drsp_o[1]),
      .ld_valid_i      (1'b0),
      .ld_ready_o      (set1_ld_ready),
      .ld_req_i        ('0),
      .ld_rsp_o        (set1_ld_rsp),
      .wr_burst_valid_i(1'b0),
      .wr_burst_ready_o(set1_wr_burst_ready),
      .wr_burst_i      ('0),
      .wr_beat_valid_i (1'b0),
      .wr_beat_ready_o (set1_wr_beat_ready),
      .wr_beat_i       ('0),
      .wr_done_o       (set1_wr_done),
      .chk_valid_i     (1'b0),
      .chk_ready_o     (set1_chk_ready),
      .chk_req_i       ('0),
      .chk_rsp_o       (set1_chk_rsp),
      .chk_drop_o      (),
      .rd_idle_o       (data_rd_idle[1]),
      .wr_idle_o       (data_wr_idle[1]),
      .wr_soc_hold_o   (),
      .wr_limit_o      (),
      .err_o           (set_err[1]),
      .err_ready_i     (set_err_ready[1]),
      .axi_awid_o      (m1d_axi_awid_o),
      .axi_awaddr_o    (m1d_axi_awaddr_o),
      .axi_awlen_o     (m1d_axi_awlen_o),
      .axi_awsize_o    (m1d_axi_awsize_o),
      .axi_awburst_o   (m1d_axi_awburst_o),
      .axi_awlock_o    (m1d_axi_awlock_o),
      .axi_awcache_o   (m1d_axi_awcache_o),
      .axi_awprot_o    (m1d_axi_awprot_o),
      .axi_awqos_o     (m1d_axi_awqos_o),
      .axi_awvalid_o   (m1d_axi_awvalid_o),
      .axi_awready_i   (m1d_axi_awready_i),
      .axi_wdata_o     (m1d_axi_wdata_o),
      .axi_wstrb_o     (m1d_axi_wstrb_o),
      .axi_wlast_o     (m1d_axi_wlast_o),
      .axi_wvalid_o    (m1d_axi_wvalid_o),
      .axi_wready_i    (m1d_axi_wready_i),
      .axi_bid_i       (m1d_axi_bid_i),
      .axi_bresp_i     (m1d_axi_bresp_i),
      .axi_bvalid_i    (m1d_axi_bvalid_i),
      .axi_bready_o    (m1d_axi_bready_o),
      .axi_arid_o      (m1d_axi_arid_o),
      .axi_araddr_o    (m1d_axi_araddr_o),
      .axi_arlen_o     (m1d_axi_arlen_o),
      .axi_arsize_o    (m1d_axi_arsize_o),
      .axi_arburst_o   (m1d_axi_arburst_o),
      .axi_arlock_o    (m1d_axi_arlock_o),
      .axi_arcache_o   (m1d_axi_arcache_o),
      .axi_arprot_o    (m1d_axi_arprot_o),
      .axi_arqos_o     (m1d_axi_arqos_o),
      .axi_arvalid_o   (m1d_axi_arvalid_o),
      .axi_arready_i   (m1d_axi_arready_i),
      .axi_rid_i       (m1d_axi_rid_i),
      .axi_rdata_i     (m1d_axi_rdata_i),
      .axi_rresp_i     (m1d_axi_rresp_i),
      .axi_rlast_i     (m1d_axi_rlast_i),
      .axi_rvalid_i    (m1d_axi_rvalid_i),
      .axi_rready_o    (m1d_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // Status and errors
  // ---------------------------------------------------------------------------

  assign rd_idle_o = fetch_idle & data_rd_idle;
  assign wr_idle_o = data_wr_idle;

  // Set 0 reports first, and set 1 holds its error until the port is free
  assign set_err_ready[0] = 1'b1;
  assign set_err_ready[1] = !set_err[0].valid && !fetch0_refused;

  always_comb begin
    refused_err       = '0;
    refused_err.valid = 1'b1;
    refused_err.cause = ERR_FETCH_DEVICE;
    refused_err.field = FLD_NONE;
    refused_err.addr  = fetch0_refused_addr;
  end

  always_comb begin
    err_d = set_err[1];
    if (set_err[0].valid) begin
      err_d = set_err[0];
    end else if (fetch0_refused) begin
      err_d = refused_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_d;
  end

  always_comb begin
    err_o       = err_q;
    err_o.valid = err_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(
      set1_quiet_outside_split,
      lock |-> !(m1f_axi_arvalid_o || m1d_axi_arvalid_o || m1d_axi_awvalid_o || m1d_axi_wvalid_o),
      clk_i, rst_ni)

  `KUN_ASSERT(set1_no_request_outside_split, lock |-> !(fetch_ready_o[1] || dreq_ready_o[1]),
              clk_i, rst_ni)

  `KUN_ASSERT(lockstep_no_split_request, lock |-> !dreq_ready_o[0], clk_i, rst_ni)

  `KUN_ASSERT(split_no_lockstep_source,
              split |-> !(ld_ready_o || wr_burst_ready_o || wr_beat_ready_o || chk_ready_o), clk_i,
              rst_ni)

  // A set-0 error comes only from a split-mode write, and the mode changes only
  // once that write's response has left, so a lockstep refusal never meets it.
  `KUN_ASSERT(refusal_never_meets_set0_error, !(set_err[0].valid && fetch0_refused), clk_i, rst_ni)

  `KUN_ASSERT(error_cause_known,
              err_o.valid |-> ((err_o.cause == ERR_BUS_WRITE) || (err_o.cause == ERR_FETCH_DEVICE)),
              clk_i, rst_ni)

endmodule
