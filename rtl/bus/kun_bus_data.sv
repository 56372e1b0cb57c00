// =============================================================================
// kun_bus_data.sv
// Data master of one set with its request sources
// =============================================================================

module kun_bus_data
  import kun_pkg::*;
  import kun_bus_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            split_i,
    input  logic                                            lock_i,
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
    // Status and errors
    output logic                                            rd_idle_o,
    output logic                                            wr_idle_o,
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

  localparam int unsigned OUT_CNT_W = $clog2(AXI_MAX_OUTSTAND + 1);
  localparam int unsigned LOAD_CNT_W = $clog2(MAX_LOADS + 1);
  localparam logic [AXI_ID_W-1:0] WRITE_ID = '0;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam logic [3:0] CACHE_DEVICE = 4'b0000;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned BEAT_QUEUE_DEPTH = 4;

  // Split front
  logic                                                             sp_ld_valid;
  logic                                                             sp_ld_ready;
  kun_ld_req_t                                                      sp_ld;
  logic                                                             sp_ld_device;
  logic                                                             sp_st_valid;
  logic                                                             sp_st_ready;
  kun_wr_burst_t                                                    sp_st_burst;
  kun_wr_beat_t                                                     sp_st_beat;
  logic                                                             sp_at_valid;
  logic                                                             sp_at_ready;
  kun_chk_req_t                                                     sp_at_req;
  logic               [                 DATA_ID_W-1:0]              sp_at_id;
  logic                                                             sp_fence_valid;
  logic                                                             sp_fence_ready;
  logic               [                 DATA_ID_W-1:0]              sp_fence_id;
  logic               [                   PADDR_W-1:0]              sp_query_addr;
  logic                                                             sp_rd_pending;
  logic                                                             sp_wr_pending;

  // Atomic engine
  logic                                                             at_req_valid;
  logic                                                             at_req_ready;
  kun_chk_req_t                                                     at_req;
  logic               [                 DATA_ID_W-1:0]              at_req_id;
  kun_chk_rsp_t                                                     at_rsp;
  logic               [                 DATA_ID_W-1:0]              at_rsp_id;
  logic                                                             at_busy;
  logic                                                             at_write_busy;
  logic                                                             at_ar_valid;
  logic                                                             at_ar_ready;
  logic               [                   PADDR_W-1:0]              at_ar_addr;
  kun_size_e                                                        at_ar_size;
  logic                                                             at_ar_lock;
  logic                                                             at_ar_device;
  logic                                                             at_r_valid;
  logic                                                             at_aw_valid;
  logic                                                             at_aw_ready;
  logic               [                   PADDR_W-1:0]              at_aw_addr;
  kun_size_e                                                        at_aw_size;
  logic                                                             at_aw_lock;
  logic                                                             at_aw_device;
  logic                                                             at_w_valid;
  logic                                                             at_w_ready;
  logic               [                AXI_DATA_W-1:0]              at_w_data;
  logic               [                AXI_STRB_W-1:0]              at_w_strb;
  logic                                                             at_b_valid;

  // Loads
  logic                                                             load_valid;
  logic                                                             load_ready;
  kun_ld_req_t                                                      load_req;
  logic                                                             load_device;
  logic                                                             load_room;
  logic                                                             load_fire;
  logic                                                             load_done;
  logic               [                LOAD_CNT_W-1:0]              load_count_q;
  logic               [                LOAD_CNT_W-1:0]              load_count_d;
  kun_bus_load_info_t [                 MAX_LOADS-1:0]              load_info_q;
  kun_bus_load_info_t                                               load_info;
  logic               [                 MAX_LOADS-1:0]              load_pending_q;
  logic               [                 MAX_LOADS-1:0]              load_pending_d;
  logic               [                 MAX_LOADS-1:0][PADDR_W-1:3] load_word_q;
  logic               [                 MAX_LOADS-1:0]              load_word_match;
  logic                                                             load_hazard;
  logic               [                      XLEN-1:0]              load_data;
  logic               [                      XLEN-1:0]              load_value;

  // Plain writes
  logic                                                             wt_push_valid;
  logic                                                             wt_push_ready;
  kun_wr_burst_t                                                    wt_push;
  logic                                                             wt_aw_valid;
  logic                                                             wt_aw_ready;
  // Only part of each entry is needed at either end
  /* verilator lint_off UNUSEDSIGNAL */
  kun_wr_burst_t                                                    wt_aw;
  kun_wr_burst_t                                                    wt_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                             wt_pop;
  logic                                                             wt_hazard;
  logic               [                 OUT_CNT_W-1:0]              wt_count;
  logic                                                             wt_empty;
  logic                                                             wt_full;
  logic                                                             beat_queue_ready;
  logic                                                             beat_queue_valid;
  kun_wr_beat_t                                                     beat_queue_data;
  logic                                                             beat_queue_empty;
  logic               [$clog2(BEAT_QUEUE_DEPTH+1)-1:0]              beat_queue_count;
  logic                                                             beat_queue_full;
  logic                                                             beat_valid;
  logic                                                             beat_ready;
  kun_wr_beat_t                                                     beat;
  logic               [                 OUT_CNT_W-1:0]              w_credit_q;
  logic               [                 OUT_CNT_W-1:0]              w_credit_d;

  // Channel slices
  logic                                                             ar_in_valid;
  logic                                                             ar_in_ready;
  kun_bus_addr_t                                                    ar_in;
  kun_bus_addr_t                                                    ar_out;
  logic                                                             aw_in_valid;
  logic                                                             aw_in_ready;
  kun_bus_addr_t                                                    aw_in;
  kun_bus_addr_t                                                    aw_out;
  logic                                                             w_in_valid;
  logic                                                             w_in_ready;
  kun_bus_wdata_t                                                   w_in;
  kun_bus_wdata_t                                                   w_out;
  logic                                                             r_out_valid;
  logic                                                             r_out_ready;
  kun_bus_rbeat_t                                                   r_in;
  kun_bus_rbeat_t                                                   r_out;
  logic                                                             b_out_valid;
  logic                                                             b_out_ready;
  kun_bus_bbeat_t                                                   b_in;
  kun_bus_bbeat_t                                                   b_out;
  logic                                                             r_load;
  logic                                                             b_plain;

  // Responses
  logic                                                             drsp_valid_q;
  kun_drsp_t                                                        drsp_q;
  kun_drsp_t                                                        drsp_d;
  logic                                                             ld_rsp_valid_q;
  kun_ld_rsp_t                                                      ld_rsp_q;
  kun_ld_rsp_t                                                      ld_rsp_d;
  logic                                                             wr_done_valid_q;
  kun_wr_done_t                                                     wr_done_q;
  kun_wr_done_t                                                     wr_done_d;
  logic                                                             err_pending_q;
  logic               [                   PADDR_W-1:0]              err_addr_q;
  logic                                                             err_new;

  // Clear in reset only, for the fixed AXI fields
  logic                                                             live_q;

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
      .reads_done_i ((load_count_q == '0) && !at_busy),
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
      .dev_enable_i    (dev_enable_i),
      .dev_base_i      (dev_base_i),
      .dev_limit_i     (dev_limit_i),
      .req_valid_i     (at_req_valid),
      .req_ready_o     (at_req_ready),
      .req_i           (at_req),
      .req_id_i        (at_req_id),
      .rsp_o           (at_rsp),
      .rsp_id_o        (at_rsp_id),
      .busy_o          (at_busy),
      .write_busy_o    (at_write_busy),
      .ar_valid_o      (at_ar_valid),
      .ar_ready_i      (at_ar_ready),
      .ar_addr_o       (at_ar_addr),
      .ar_size_o       (at_ar_size),
      .ar_lock_o       (at_ar_lock),
      .ar_device_o     (at_ar_device),
      .r_valid_i       (at_r_valid),
      .r_data_i        (r_out.data),
      .r_resp_i        (r_out.resp),
      .aw_valid_o      (at_aw_valid),
      .aw_ready_i      (at_aw_ready),
      .aw_addr_o       (at_aw_addr),
      .aw_size_o       (at_aw_size),
      .aw_lock_o       (at_aw_lock),
      .aw_device_o     (at_aw_device),
      .w_valid_o       (at_w_valid),
      .w_ready_i       (at_w_ready),
      .w_data_o        (at_w_data),
      .w_strb_o        (at_w_strb),
      .b_valid_i       (at_b_valid),
      .b_resp_i        (b_out.resp),
      .snoop_valid_i   (wt_push_valid && wt_push_ready),
      .snoop_addr_i    (wt_push.addr),
      .snoop_beats_m1_i(wt_push.beats_m1)
  );

  assign chk_rsp_o = '{
          valid: at_rsp.valid && lock_i,
          data: at_rsp.data,
          err: at_rsp.err,
          wrote: at_rsp.wrote
      };

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------

  always_comb begin
    if (split_i) begin
      load_valid  = sp_ld_valid;
      load_req    = sp_ld;
      load_device = sp_ld_device;
    end else begin
      load_valid  = lock_i && ld_valid_i;
      load_req    = ld_req_i;
      load_device = 1'b0;
    end
  end

  // The engine has at most one read in flight and then waits a full round
  // trip, so giving it priority never starves the loads.
  assign load_room   = load_count_q != LOAD_CNT_W'(MAX_LOADS);
  assign at_ar_ready = ar_in_ready;
  assign load_ready  = ar_in_ready && !at_ar_valid && load_room;
  assign load_fire   = load_valid && load_ready;
  assign sp_ld_ready = split_i && load_ready;
  assign ld_ready_o  = lock_i && load_ready;

  // Valid is only raised while the slice is ready, so a request is never
  // withdrawn from the slice input.
  assign ar_in_valid = ar_in_ready && (at_ar_valid || (load_valid && load_room));

  always_comb begin
    if (at_ar_valid) begin
      ar_in = '{
          id: ATOMIC_ID,
          addr: at_ar_addr,
          beats_m1: '0,
          size: at_ar_size,
          lock: at_ar_lock,
          device: at_ar_device
      };
    end else begin
      ar_in = '{
          id: {1'b0, load_req.id},
          addr: load_req.addr,
          beats_m1: '0,
          size: load_req.size,
          lock: 1'b0,
          device: load_device
      };
    end
  end

  kun_axi_slice #(
      .WIDTH($bits(kun_bus_addr_t))
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_in_valid),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(axi_arvalid_o),
      .out_ready_i(axi_arready_i),
      .out_data_o (ar_out)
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
  // Read data
  // ---------------------------------------------------------------------------

  assign r_in = '{id: axi_rid_i, data: axi_rdata_i, resp: axi_rresp_i};

  kun_axi_slice #(
      .WIDTH($bits(kun_bus_rbeat_t))
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_rvalid_i),
      .in_ready_o (axi_rready_o),
      .in_data_i  (r_in),
      .out_valid_o(r_out_valid),
      .out_ready_i(r_out_ready),
      .out_data_o (r_out)
  );

  // Atomic and fence responses go out first on the split response port, and
  // a load beat waits in the slice for that cycle.
  assign at_r_valid  = r_out_valid && r_out.id[AXI_ID_W-1];
  assign r_load      = r_out_valid && !r_out.id[AXI_ID_W-1];
  assign r_out_ready = r_out.id[AXI_ID_W-1] || !(split_i && (at_rsp.valid || sp_fence_valid));
  assign load_done   = r_load && r_out_ready;

  always_ff @(posedge clk_i) begin
    if (load_fire) begin
      load_info_q[load_req.id] <= '{offset: load_req.addr[2:0], size: load_req.size};
    end
  end

  assign load_info = load_info_q[r_out.id[DATA_ID_W-1:0]];

  // Words of loads still in flight, for the split front's store check
  always_ff @(posedge clk_i) begin
    if (load_fire) begin
      load_word_q[load_req.id] <= load_req.addr[PADDR_W-1:3];
    end
  end

  always_comb begin
    load_pending_d = load_pending_q;
    if (load_done) begin
      load_pending_d[r_out.id[DATA_ID_W-1:0]] = 1'b0;
    end
    if (load_fire) begin
      load_pending_d[load_req.id] = 1'b1;
    end
    for (int i = 0; i < MAX_LOADS; i++) begin
      load_word_match[i] = load_pending_q[i] && (load_word_q[i] == sp_query_addr[PADDR_W-1:3]);
    end
  end

  assign load_hazard = |load_word_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= '0;
    end else begin
      load_pending_q <= load_pending_d;
    end
  end

  kun_bus_lane_extract u_load_extract (
      .data_i  (r_out.data),
      .offset_i(load_info.offset),
      .size_i  (load_info.size),
      .data_o  (load_data)
  );

  // A read error returns zero data
  assign load_value = r_out.resp[1] ? '0 : load_data;

  always_comb begin
    load_count_d = load_count_q;
    if (load_fire && !load_done) begin
      load_count_d = load_count_q + 1'b1;
    end else if (!load_fire && load_done) begin
      load_count_d = load_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_count_q <= '0;
    end else begin
      load_count_q <= load_count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Core responses
  // ---------------------------------------------------------------------------

  assign sp_fence_ready = split_i && !at_rsp.valid;

  always_comb begin
    drsp_d = '0;
    if (split_i && at_rsp.valid) begin
      drsp_d = '{valid: 1'b1, id: at_rsp_id, data: at_rsp.data, err: at_rsp.err};
    end else if (sp_fence_valid && sp_fence_ready) begin
      drsp_d = '{valid: 1'b1, id: sp_fence_id, data: '0, err: 1'b0};
    end else if (split_i && load_done) begin
      drsp_d = '{valid: 1'b1, id: r_out.id[DATA_ID_W-1:0], data: load_value, err: r_out.resp[1]};
    end
  end

  always_comb begin
    ld_rsp_d = '{
        valid: lock_i && load_done,
        id: r_out.id[DATA_ID_W-1:0],
        data: load_value,
        err: r_out.resp[1]
    };
  end

  // The response data is reset, because it reaches the core's port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drsp_valid_q   <= 1'b0;
      drsp_q         <= '0;
      ld_rsp_valid_q <= 1'b0;
      ld_rsp_q       <= '0;
    end else begin
      drsp_valid_q   <= drsp_d.valid;
      drsp_q         <= drsp_d;
      ld_rsp_valid_q <= ld_rsp_d.valid;
      ld_rsp_q       <= ld_rsp_d;
    end
  end

  always_comb begin
    drsp_o         = drsp_q;
    drsp_o.valid   = drsp_valid_q;
    ld_rsp_o       = ld_rsp_q;
    ld_rsp_o.valid = ld_rsp_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Write table and beats
  // ---------------------------------------------------------------------------

  always_comb begin
    if (split_i) begin
      wt_push_valid = sp_st_valid && beat_queue_ready;
      wt_push       = sp_st_burst;
    end else begin
      wt_push_valid = lock_i && wr_burst_valid_i;
      wt_push       = wr_burst_i;
    end
  end

  assign sp_st_ready      = split_i && wt_push_ready && beat_queue_ready;
  assign wr_burst_ready_o = lock_i && wt_push_ready;

  kun_bus_wtable u_wtable (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reserve_i   (at_write_busy),
      .push_valid_i(wt_push_valid),
      .push_ready_o(wt_push_ready),
      .push_i      (wt_push),
      .aw_valid_o  (wt_aw_valid),
      .aw_ready_i  (wt_aw_ready),
      .aw_o        (wt_aw),
      .pop_i       (wt_pop),
      .head_o      (wt_head),
      .query_addr_i(sp_query_addr),
      .hazard_o    (wt_hazard),
      .count_o     (wt_count),
      .empty_o     (wt_empty)
  );

  // A split store's beat waits here for its address to issue
  kun_fifo #(
      .WIDTH($bits(kun_wr_beat_t)),
      .DEPTH(BEAT_QUEUE_DEPTH)
  ) u_beat_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(split_i && sp_st_valid && wt_push_ready),
      .push_ready_o(beat_queue_ready),
      .push_data_i (sp_st_beat),
      .pop_valid_o (beat_queue_valid),
      .pop_ready_i (split_i && beat_ready),
      .pop_data_o  (beat_queue_data),
      .count_o     (beat_queue_count),
      .empty_o     (beat_queue_empty),
      .full_o      (beat_queue_full)
  );

  always_comb begin
    if (split_i) begin
      beat_valid = beat_queue_valid;
      beat       = beat_queue_data;
    end else begin
      beat_valid = lock_i && wr_beat_valid_i;
      beat       = wr_beat_i;
    end
  end

  assign wr_beat_ready_o = lock_i && beat_ready;

  // ---------------------------------------------------------------------------
  // Write addresses
  // ---------------------------------------------------------------------------

  // The engine's address waits until every plain burst already addressed has
  // sent its data, so its single beat is next on W. Plain addresses are held
  // back while the engine waits, so it cannot be starved.
  assign wt_full = wt_count == OUT_CNT_W'(AXI_MAX_OUTSTAND);
  assign at_aw_ready = aw_in_ready && (w_credit_q == '0) && !wt_full;
  assign wt_aw_ready = aw_in_ready && !at_aw_valid;
  assign aw_in_valid = at_aw_valid ? at_aw_ready : (wt_aw_valid && aw_in_ready);

  always_comb begin
    if (at_aw_valid) begin
      aw_in = '{
          id: ATOMIC_ID,
          addr: at_aw_addr,
          beats_m1: '0,
          size: at_aw_size,
          lock: at_aw_lock,
          device: at_aw_device
      };
    end else begin
      aw_in = '{
          id: WRITE_ID,
          addr: wt_aw.addr,
          beats_m1: wt_aw.beats_m1,
          size: wt_aw.size,
          lock: 1'b0,
          device: wt_aw.device
      };
    end
  end

  kun_axi_slice #(
      .WIDTH($bits(kun_bus_addr_t))
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_in_valid),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(axi_awvalid_o),
      .out_ready_i(axi_awready_i),
      .out_data_o (aw_out)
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

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  // Plain beats flow only for bursts whose address has gone ahead
  assign at_w_ready = w_in_ready;
  assign beat_ready = w_in_ready && !at_w_valid && (w_credit_q != '0);
  assign w_in_valid = w_in_ready && (at_w_valid || (beat_valid && (w_credit_q != '0)));

  always_comb begin
    if (at_w_valid) begin
      w_in = '{data: at_w_data, strb: at_w_strb, last: 1'b1};
    end else begin
      w_in = '{data: beat.data, strb: beat.strb, last: beat.last};
    end
  end

  always_comb begin
    w_credit_d = w_credit_q;
    if ((wt_aw_valid && wt_aw_ready) && !(beat_valid && beat_ready && beat.last)) begin
      w_credit_d = w_credit_q + 1'b1;
    end else if (!(wt_aw_valid && wt_aw_ready) && (beat_valid && beat_ready && beat.last)) begin
      w_credit_d = w_credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_credit_q <= '0;
    end else begin
      w_credit_q <= w_credit_d;
    end
  end

  kun_axi_slice #(
      .WIDTH($bits(kun_bus_wdata_t))
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(axi_wvalid_o),
      .out_ready_i(axi_wready_i),
      .out_data_o (w_out)
  );

  assign axi_wdata_o = w_out.data;
  assign axi_wstrb_o = w_out.strb;
  assign axi_wlast_o = w_out.last;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  assign b_in = '{id: axi_bid_i, resp: axi_bresp_i};

  kun_axi_slice #(
      .WIDTH($bits(kun_bus_bbeat_t))
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_bvalid_i),
      .in_ready_o (axi_bready_o),
      .in_data_i  (b_in),
      .out_valid_o(b_out_valid),
      .out_ready_i(b_out_ready),
      .out_data_o (b_out)
  );

  // A plain response waits while an earlier error is still unreported
  assign at_b_valid  = b_out_valid && b_out.id[AXI_ID_W-1];
  assign b_plain     = b_out_valid && !b_out.id[AXI_ID_W-1];
  assign b_out_ready = b_out.id[AXI_ID_W-1] || !err_pending_q;
  assign wt_pop      = b_plain && b_out_ready;
  assign err_new     = wt_pop && split_i && b_out.resp[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
    end else if (err_new) begin
      err_pending_q <= 1'b1;
    end else if (err_ready_i) begin
      err_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_new) begin
      err_addr_q <= wt_head.addr;
    end
  end

  always_comb begin
    err_o       = '0;
    err_o.valid = err_pending_q;
    err_o.cause = ERR_BUS_WRITE;
    err_o.field = FLD_NONE;
    err_o.addr  = err_addr_q;
  end

  always_comb begin
    wr_done_d = '{
        valid: wt_pop && lock_i,
        err: b_out.resp[1],
        addr: wt_head.addr,
        epoch: wt_head.epoch
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_q <= 1'b0;
    end else begin
      wr_done_valid_q <= wr_done_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_done_q <= wr_done_d;
  end

  always_comb begin
    wr_done_o       = wr_done_q;
    wr_done_o.valid = wr_done_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Idle flags
  // ---------------------------------------------------------------------------

  assign rd_idle_o = (load_count_q == '0) && !at_busy && !sp_rd_pending;
  assign wr_idle_o = wt_empty && !at_busy && !sp_wr_pending && beat_queue_empty &&
      (w_credit_q == '0);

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

  // Responses
  `KUN_ASSERT(error_without_data, (drsp_o.valid && drsp_o.err) |-> (drsp_o.data == '0), clk_i,
              rst_ni)

  // Outstanding limits
  `KUN_ASSERT(loads_bounded, load_count_q <= LOAD_CNT_W'(MAX_LOADS), clk_i, rst_ni)

  // The engine's write counts once its address has left
  `KUN_ASSERT(writes_bounded,
              (32'(wt_count) + 32'(at_write_busy && !at_aw_valid)) <= AXI_MAX_OUTSTAND, clk_i,
              rst_ni)

  `KUN_ASSERT(credit_bounded, w_credit_q <= wt_count, clk_i, rst_ni)

  // Responses match requests
  `KUN_ASSERT(load_beat_asked, r_load |-> (load_count_q != '0), clk_i, rst_ni)

  `KUN_ASSERT(load_id_free, load_fire |-> !load_pending_q[load_req.id], clk_i, rst_ni)

  `KUN_ASSERT(load_pending_count, $countones(load_pending_q) == 32'(load_count_q), clk_i, rst_ni)

  `KUN_ASSERT(write_response_asked, b_plain |-> !wt_empty, clk_i, rst_ni)

  `KUN_ASSERT(atomic_read_taken, at_r_valid |-> at_busy, clk_i, rst_ni)

  // Sources by mode
  `KUN_ASSERT(lockstep_writes_from_drain,
              (lock_i && wt_push_valid && wt_push_ready) |-> (wr_burst_valid_i && wr_burst_ready_o),
              clk_i, rst_ni)

  `KUN_ASSERT(lockstep_no_split_store, lock_i |-> !sp_st_valid, clk_i, rst_ni)

  `KUN_ASSERT(modes_exclusive, !(split_i && lock_i), clk_i, rst_ni)

  `KUN_ASSERT(one_response_source, $onehot0({split_i && at_rsp.valid,
                                             sp_fence_valid && sp_fence_ready,
                                             split_i && load_done}), clk_i, rst_ni)

  `KUN_ASSERT(beat_queue_bounded, beat_queue_full |-> (32'(beat_queue_count) == BEAT_QUEUE_DEPTH),
              clk_i, rst_ni)

  `KUN_COVER(atomic_write_behind_plain, at_aw_valid && (w_credit_q != '0), clk_i, rst_ni)

  `KUN_COVER(load_waits_for_atomic_response, r_load && split_i && at_rsp.valid, clk_i, rst_ni)

endmodule
