// =============================================================================
// kun_bus_data.sv
// Data master of one set with its request sources
// =============================================================================

module kun_bus_data
  import kun_pkg::*;
  import kun_bus_pkg::*;
#(
    parameter int unsigned AXI_OUTSTANDING = AXI_MAX_OUTSTAND
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            split_i,
    input  logic                                            lock_i,
    input  logic                                            read_stop_i,
    input  logic                                            resv_clear_i,
    input  logic          [NUM_DEV_RANGES-1:0]              dev_enable_i,
    input  logic          [NUM_DEV_RANGES-1:0][PADDR_W-1:0] dev_base_i,
    input  logic          [NUM_DEV_RANGES-1:0][PADDR_W-1:0] dev_limit_i,
    // Split-mode core requests
    input  logic                                            dreq_valid_i,
    output logic                                            dreq_ready_o,
    input  kun_dreq_t                                       dreq_i,
    output kun_drsp_t                                       drsp_o,
    // Lockstep loads
    input  logic                                            ld_valid_i,
    output logic                                            ld_ready_o,
    input  kun_ld_req_t                                     ld_req_i,
    output kun_ld_rsp_t                                     ld_rsp_o,
    // Lockstep write bursts
    input  logic                                            wr_burst_valid_i,
    output logic                                            wr_burst_ready_o,
    input  kun_wr_burst_t                                   wr_burst_i,
    input  logic                                            wr_beat_valid_i,
    output logic                                            wr_beat_ready_o,
    input  kun_wr_beat_t                                    wr_beat_i,
    output kun_wr_done_t                                    wr_done_o,
    // Lockstep checked accesses
    input  logic                                            chk_valid_i,
    output logic                                            chk_ready_o,
    input  kun_chk_req_t                                    chk_req_i,
    output kun_chk_rsp_t                                    chk_rsp_o,
    output logic                                            chk_drop_o,
    // Status and errors
    output logic                                            rd_idle_o,
    output logic                                            wr_idle_o,
    output logic                                            wr_soc_hold_o,
    output logic                                            wr_limit_o,
    output kun_err_t                                        err_o,
    input  logic                                            err_ready_i,
    // AXI master
    output logic          [      AXI_ID_W-1:0]              axi_awid_o,
    output logic          [    AXI_ADDR_W-1:0]              axi_awaddr_o,
    output logic          [     AXI_LEN_W-1:0]              axi_awlen_o,
    output logic          [               2:0]              axi_awsize_o,
    output logic          [               1:0]              axi_awburst_o,
    output logic                                            axi_awlock_o,
    output logic          [               3:0]              axi_awcache_o,
    output logic          [               2:0]              axi_awprot_o,
    output logic          [               3:0]              axi_awqos_o,
    output logic                                            axi_awvalid_o,
    input  logic                                            axi_awready_i,
    output logic          [    AXI_DATA_W-1:0]              axi_wdata_o,
    output logic          [    AXI_STRB_W-1:0]              axi_wstrb_o,
    output logic                                            axi_wlast_o,
    output logic                                            axi_wvalid_o,
    input  logic                                            axi_wready_i,
    input  logic          [      AXI_ID_W-1:0]              axi_bid_i,
    input  logic          [               1:0]              axi_bresp_i,
    input  logic                                            axi_bvalid_i,
    output logic                                            axi_bready_o,
    output logic          [      AXI_ID_W-1:0]              axi_arid_o,
    output logic          [    AXI_ADDR_W-1:0]              axi_araddr_o,
    output logic          [     AXI_LEN_W-1:0]              axi_arlen_o,
    output logic          [               2:0]              axi_arsize_o,
    output logic          [               1:0]              axi_arburst_o,
    output logic                                            axi_arlock_o,
    output logic          [               3:0]              axi_arcache_o,
    output logic          [               2:0]              axi_arprot_o,
    output logic          [               3:0]              axi_arqos_o,
    output logic                                            axi_arvalid_o,
    input  logic                                            axi_arready_i,
    input  logic          [      AXI_ID_W-1:0]              axi_rid_i,
    input  logic          [    AXI_DATA_W-1:0]              axi_rdata_i,
    input  logic          [               1:0]              axi_rresp_i,
    // Every data read is a single beat, so RLAST carries nothing new
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                            axi_rlast_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            axi_rvalid_i,
    output logic                                            axi_rready_o
);

  `include "kun_assert.svh"

  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam logic [3:0] CACHE_DEVICE = 4'b0000;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Split front
  logic                            sp_ld_valid;
  logic                            sp_ld_ready;
  kun_ld_req_t                     sp_ld;
  logic                            sp_ld_device;
  logic                            sp_st_valid;
  logic                            sp_st_ready;
  kun_wr_burst_t                   sp_st_burst;
  kun_wr_beat_t                    sp_st_beat;
  logic                            sp_at_valid;
  logic                            sp_at_ready;
  kun_chk_req_t                    sp_at_req;
  logic           [ DATA_ID_W-1:0] sp_at_id;
  logic                            sp_fence_valid;
  logic                            sp_fence_ready;
  logic           [ DATA_ID_W-1:0] sp_fence_id;
  logic           [   PADDR_W-1:0] sp_query_addr;
  logic                            sp_rd_pending;
  logic                            sp_wr_pending;

  // Atomic engine
  logic                            at_req_valid;
  logic                            at_req_ready;
  kun_chk_req_t                    at_req;
  logic           [ DATA_ID_W-1:0] at_req_id;
  kun_chk_rsp_t                    at_rsp;
  logic           [ DATA_ID_W-1:0] at_rsp_id;
  logic                            at_rsp_ready;
  logic                            at_drop;
  logic                            at_busy;
  logic                            at_write_busy;
  logic                            at_ar_valid;
  logic                            at_ar_ready;
  logic           [   PADDR_W-1:0] at_ar_addr;
  kun_size_e                       at_ar_size;
  logic                            at_ar_lock;
  logic                            at_ar_device;
  logic                            at_ar_first;
  logic                            at_r_valid;
  logic           [AXI_DATA_W-1:0] at_r_data;
  logic           [           1:0] at_r_resp;
  logic                            at_aw_valid;
  logic                            at_aw_ready;
  logic           [   PADDR_W-1:0] at_aw_addr;
  kun_size_e                       at_aw_size;
  logic                            at_aw_lock;
  logic                            at_aw_device;
  logic                            at_aw_first;
  logic                            at_w_valid;
  logic                            at_w_ready;
  logic           [AXI_DATA_W-1:0] at_w_data;
  logic           [AXI_STRB_W-1:0] at_w_strb;
  logic                            at_b_valid;
  logic           [           1:0] at_b_resp;
  logic                            snoop_valid;
  logic           [   PADDR_W-1:0] snoop_addr;
  logic           [           2:0] snoop_beats_m1;

  // Read and write halves
  logic                            load_hazard;
  logic                            loads_idle;
  logic                            wt_hazard;
  logic                            wt_empty;
  logic                            writes_idle;

  // Channels
  kun_bus_addr_t                   ar_out;
  kun_bus_addr_t                   aw_out;
  kun_bus_wdata_t                  w_out;
  kun_bus_rbeat_t                  r_in;
  kun_bus_bbeat_t                  b_in;

  // Clear in reset only, for the fixed AXI fields
  logic                            live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Split-mode front
  // ---------------------------------------------------------------------------

  kun_bus_split u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (split_i),
      .dev_enable_i (dev_enable_i),
      .dev_base_i   (dev_base_i),
      .dev_limit_i  (dev_limit_i),
      .dreq_valid_i (dreq_valid_i),
      .dreq_ready_o (dreq_ready_o),
      .dreq_i       (dreq_i),
      .ld_valid_o   (sp_ld_valid),
      .ld_ready_i   (sp_ld_ready),
      .ld_o         (sp_ld),
      .ld_device_o  (sp_ld_device),
      .st_valid_o   (sp_st_valid),
      .st_ready_i   (sp_st_ready),
      .st_burst_o   (sp_st_burst),
      .st_beat_o    (sp_st_beat),
      .at_valid_o   (sp_at_valid),
      .at_ready_i   (sp_at_ready),
      .at_req_o     (sp_at_req),
      .at_id_o      (sp_at_id),
      .fence_valid_o(sp_fence_valid),
      .fence_ready_i(sp_fence_ready),
      .fence_id_o   (sp_fence_id),
      .query_addr_o (sp_query_addr),
      .word_hazard_i(wt_hazard),
      .read_hazard_i(load_hazard),
      .writes_done_i(wt_empty),
      .reads_done_i (loads_idle && !at_busy),
      .atomic_busy_i(at_busy),
      .rd_pending_o (sp_rd_pending),
      .wr_pending_o (sp_wr_pending)
  );

  // ---------------------------------------------------------------------------
  // Atomic engine
  // ---------------------------------------------------------------------------

  always_comb begin
    if (split_i) begin
      at_req_valid = sp_at_valid;
      at_req       = sp_at_req;
      at_req_id    = sp_at_id;
    end else begin
      at_req_valid = lock_i && chk_valid_i;
      at_req       = chk_req_i;
      at_req_id    = '0;
    end
  end

  assign sp_at_ready = split_i && at_req_ready;
  assign chk_ready_o = lock_i && at_req_ready;

  kun_bus_atomic u_atomic (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .resv_clear_i    (resv_clear_i),
      .stop_i          (read_stop_i),
      .dev_enable_i    (dev_enable_i),
      .dev_base_i      (dev_base_i),
      .dev_limit_i     (dev_limit_i),
      .req_valid_i     (at_req_valid),
      .req_ready_o     (at_req_ready),
      .req_i           (at_req),
      .req_id_i        (at_req_id),
      .rsp_o           (at_rsp),
      .rsp_id_o        (at_rsp_id),
      .rsp_ready_i     (at_rsp_ready),
      .drop_o          (at_drop),
      .busy_o          (at_busy),
      .write_busy_o    (at_write_busy),
      .ar_valid_o      (at_ar_valid),
      .ar_ready_i      (at_ar_ready),
      .ar_addr_o       (at_ar_addr),
      .ar_size_o       (at_ar_size),
      .ar_lock_o       (at_ar_lock),
      .ar_device_o     (at_ar_device),
      .ar_first_o      (at_ar_first),
      .r_valid_i       (at_r_valid),
      .r_data_i        (at_r_data),
      .r_resp_i        (at_r_resp),
      .aw_valid_o      (at_aw_valid),
      .aw_ready_i      (at_aw_ready),
      .aw_addr_o       (at_aw_addr),
      .aw_size_o       (at_aw_size),
      .aw_lock_o       (at_aw_lock),
      .aw_device_o     (at_aw_device),
      .aw_first_o      (at_aw_first),
      .w_valid_o       (at_w_valid),
      .w_ready_i       (at_w_ready),
      .w_data_o        (at_w_data),
      .w_strb_o        (at_w_strb),
      .b_valid_i       (at_b_valid),
      .b_resp_i        (at_b_resp),
      .snoop_valid_i   (snoop_valid),
      .snoop_addr_i    (snoop_addr),
      .snoop_beats_m1_i(snoop_beats_m1)
  );

  assign chk_rsp_o = '{
          valid: at_rsp.valid && lock_i,
          data: at_rsp.data,
          err: at_rsp.err,
          wrote: at_rsp.wrote
      };

  // A checked access dropped by the read stop gets no response
  assign chk_drop_o = at_drop && lock_i;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  assign r_in = '{id: axi_rid_i, data: axi_rdata_i, resp: axi_rresp_i};

  kun_bus_read u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .split_i         (split_i),
      .lock_i          (lock_i),
      .stop_i          (read_stop_i),
      .sp_ld_valid_i   (sp_ld_valid),
      .sp_ld_ready_o   (sp_ld_ready),
      .sp_ld_i         (sp_ld),
      .sp_ld_device_i  (sp_ld_device),
      .sp_fence_valid_i(sp_fence_valid),
      .sp_fence_ready_o(sp_fence_ready),
      .sp_fence_id_i   (sp_fence_id),
      .sp_query_addr_i (sp_query_addr),
      .load_hazard_o   (load_hazard),
      .drsp_o          (drsp_o),
      .ld_valid_i      (ld_valid_i),
      .ld_ready_o      (ld_ready_o),
      .ld_req_i        (ld_req_i),
      .ld_rsp_o        (ld_rsp_o),
      .at_ar_valid_i   (at_ar_valid),
      .at_ar_ready_o   (at_ar_ready),
      .at_ar_addr_i    (at_ar_addr),
      .at_ar_size_i    (at_ar_size),
      .at_ar_lock_i    (at_ar_lock),
      .at_ar_device_i  (at_ar_device),
      .at_ar_first_i   (at_ar_first),
      .at_r_valid_o    (at_r_valid),
      .at_r_data_o     (at_r_data),
      .at_r_resp_o     (at_r_resp),
      .at_rsp_i        (at_rsp),
      .at_rsp_id_i     (at_rsp_id),
      .at_rsp_ready_o  (at_rsp_ready),
      .ar_valid_o      (axi_arvalid_o),
      .ar_ready_i      (axi_arready_i),
      .ar_o            (ar_out),
      .r_valid_i       (axi_rvalid_i),
      .r_ready_o       (axi_rready_o),
      .r_i             (r_in),
      .idle_o          (loads_idle)
  );

  // The fixed fields read zero in reset like the rest of the payload
  assign axi_arid_o    = ar_out.id;
  assign axi_araddr_o  = ar_out.addr;
  assign axi_arlen_o   = '0;
  assign axi_arsize_o  = {1'b0, ar_out.size};
  assign axi_arburst_o = live_q ? BURST_INCR : 2'b00;
  assign axi_arlock_o  = ar_out.lock;
  assign axi_arcache_o = (live_q && !ar_out.device) ? CACHE_NORMAL : CACHE_DEVICE;
  assign axi_arprot_o  = 3'b000;
  assign axi_arqos_o   = '0;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  assign b_in = '{id: axi_bid_i, resp: axi_bresp_i};

  kun_bus_write #(
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .split_i         (split_i),
      .lock_i          (lock_i),
      .stop_i          (read_stop_i),
      .sp_st_valid_i   (sp_st_valid),
      .sp_st_ready_o   (sp_st_ready),
      .sp_st_burst_i   (sp_st_burst),
      .sp_st_beat_i    (sp_st_beat),
      .sp_query_addr_i (sp_query_addr),
      .word_hazard_o   (wt_hazard),
      .writes_done_o   (wt_empty),
      .wr_burst_valid_i(wr_burst_valid_i),
      .wr_burst_ready_o(wr_burst_ready_o),
      .wr_burst_i      (wr_burst_i),
      .wr_beat_valid_i (wr_beat_valid_i),
      .wr_beat_ready_o (wr_beat_ready_o),
      .wr_beat_i       (wr_beat_i),
      .wr_done_o       (wr_done_o),
      .at_write_busy_i (at_write_busy),
      .at_aw_valid_i   (at_aw_valid),
      .at_aw_ready_o   (at_aw_ready),
      .at_aw_addr_i    (at_aw_addr),
      .at_aw_size_i    (at_aw_size),
      .at_aw_lock_i    (at_aw_lock),
      .at_aw_device_i  (at_aw_device),
      .at_aw_first_i   (at_aw_first),
      .at_w_valid_i    (at_w_valid),
      .at_w_ready_o    (at_w_ready),
      .at_w_data_i     (at_w_data),
      .at_w_strb_i     (at_w_strb),
      .at_b_valid_o    (at_b_valid),
      .at_b_resp_o     (at_b_resp),
      .snoop_valid_o   (snoop_valid),
      .snoop_addr_o    (snoop_addr),
      .snoop_beats_m1_o(snoop_beats_m1),
      .aw_valid_o      (axi_awvalid_o),
      .aw_ready_i      (axi_awready_i),
      .aw_o            (aw_out),
      .w_valid_o       (axi_wvalid_o),
      .w_ready_i       (axi_wready_i),
      .w_o             (w_out),
      .b_valid_i       (axi_bvalid_i),
      .b_ready_o       (axi_bready_o),
      .b_i             (b_in),
      .err_o           (err_o),
      .err_ready_i     (err_ready_i),
      .idle_o          (writes_idle),
      .soc_hold_o      (wr_soc_hold_o),
      .limit_o         (wr_limit_o)
  );

  assign axi_awid_o    = aw_out.id;
  assign axi_awaddr_o  = aw_out.addr;
  assign axi_awlen_o   = AXI_LEN_W'(aw_out.beats_m1);
  assign axi_awsize_o  = {1'b0, aw_out.size};
  assign axi_awburst_o = live_q ? BURST_INCR : 2'b00;
  assign axi_awlock_o  = aw_out.lock;
  assign axi_awcache_o = (live_q && !aw_out.device) ? CACHE_NORMAL : CACHE_DEVICE;
  assign axi_awprot_o  = 3'b000;
  assign axi_awqos_o   = '0;

  assign axi_wdata_o = w_out.data;
  assign axi_wstrb_o = w_out.strb;
  assign axi_wlast_o = w_out.last;

  // ---------------------------------------------------------------------------
  // Idle flags
  // ---------------------------------------------------------------------------

  assign rd_idle_o = loads_idle && !at_busy && !sp_rd_pending;
  assign wr_idle_o = writes_idle && !at_busy && !sp_wr_pending;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // AXI handshakes
  `KUN_ASSERT(ar_valid_held, (axi_arvalid_o && !axi_arready_i) |=> axi_arvalid_o, clk_i, rst_ni)

  `KUN_ASSERT(ar_payload_stable, (axi_arvalid_o && !axi_arready_i) |=> $stable(ar_out), clk_i,
              rst_ni)

  `KUN_ASSERT(aw_valid_held, (axi_awvalid_o && !axi_awready_i) |=> axi_awvalid_o, clk_i, rst_ni)

  `KUN_ASSERT(aw_payload_stable, (axi_awvalid_o && !axi_awready_i) |=> $stable(aw_out), clk_i,
              rst_ni)

  `KUN_ASSERT(w_valid_held, (axi_wvalid_o && !axi_wready_i) |=> axi_wvalid_o, clk_i, rst_ni)

  `KUN_ASSERT(w_payload_stable, (axi_wvalid_o && !axi_wready_i) |=> $stable(w_out), clk_i, rst_ni)

  `KUN_ASSERT(r_ready_held, live_q |-> axi_rready_o, clk_i, rst_ni)

  `KUN_ASSERT(atomic_read_taken, at_r_valid |-> at_busy, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Checker: a device or atomic read of an access that met a stop before its
  // read was on AR is never presented. A repeated read of an AMO is not a
  // first one.
  logic at_take;
  logic at_ar_shown;
  logic at_shown_q;
  logic at_stopped_q;

  assign at_take     = at_req_valid && at_req_ready;
  assign at_ar_shown = axi_arvalid_o && (axi_arid_o == ATOMIC_ID);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_shown_q   <= 1'b0;
      at_stopped_q <= 1'b0;
    end else if (at_take) begin
      at_shown_q   <= 1'b0;
      at_stopped_q <= 1'b0;
    end else begin
      at_shown_q   <= at_shown_q || at_ar_shown;
      at_stopped_q <= at_stopped_q || (read_stop_i && at_busy && !at_shown_q && !at_ar_shown);
    end
  end

  `KUN_ASSERT(no_atomic_read_after_stop, (at_ar_shown && !at_shown_q) |-> !at_stopped_q, clk_i,
              rst_ni)
`endif

  `KUN_ASSERT(modes_exclusive, !(split_i && lock_i), clk_i, rst_ni)

endmodule
