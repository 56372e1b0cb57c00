// =============================================================================
// kun_bus_read.sv
// Data master read channels, loads and core responses
// =============================================================================

module kun_bus_read
  import kun_pkg::*;
  import kun_bus_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            split_i,
    input  logic                            lock_i,
    input  logic                            stop_i,
    // Split-mode loads and fences
    input  logic                            sp_ld_valid_i,
    output logic                            sp_ld_ready_o,
    input  kun_ld_req_t                     sp_ld_i,
    input  logic                            sp_ld_device_i,
    input  logic                            sp_fence_valid_i,
    output logic                            sp_fence_ready_o,
    input  logic           [ DATA_ID_W-1:0] sp_fence_id_i,
    input  logic           [   PADDR_W-1:0] sp_query_addr_i,
    output logic                            load_hazard_o,
    output kun_drsp_t                       drsp_o,
    // Lockstep loads
    input  logic                            ld_valid_i,
    output logic                            ld_ready_o,
    input  kun_ld_req_t                     ld_req_i,
    output kun_ld_rsp_t                     ld_rsp_o,
    // Atomic engine
    input  logic                            at_ar_valid_i,
    output logic                            at_ar_ready_o,
    input  logic           [   PADDR_W-1:0] at_ar_addr_i,
    input  kun_size_e                       at_ar_size_i,
    input  logic                            at_ar_lock_i,
    input  logic                            at_ar_device_i,
    input  logic                            at_ar_first_i,
    output logic                            at_r_valid_o,
    output logic           [AXI_DATA_W-1:0] at_r_data_o,
    output logic           [           1:0] at_r_resp_o,
    input  kun_chk_rsp_t                    at_rsp_i,
    input  logic           [ DATA_ID_W-1:0] at_rsp_id_i,
    output logic                            at_rsp_ready_o,
    // Read channels
    output logic                            ar_valid_o,
    input  logic                            ar_ready_i,
    output kun_bus_addr_t                   ar_o,
    input  logic                            r_valid_i,
    output logic                            r_ready_o,
    input  kun_bus_rbeat_t                  r_i,
    // No load in flight
    output logic                            idle_o
);

  `include "kun_assert.svh"

  localparam int unsigned LOAD_CNT_W = $clog2(MAX_LOADS + 1);

  // Loads
  logic                                             load_valid;
  logic                                             load_ready;
  kun_ld_req_t                                      load_req;
  logic                                             load_device;
  logic                                             load_room;
  logic                                             load_fire;
  logic                                             load_done;
  logic               [LOAD_CNT_W-1:0]              load_count_q;
  logic               [LOAD_CNT_W-1:0]              load_count_d;
  kun_bus_load_info_t [ MAX_LOADS-1:0]              load_info_q;
  kun_bus_load_info_t                               load_info;
  logic               [ MAX_LOADS-1:0]              load_pending_q;
  logic               [ MAX_LOADS-1:0]              load_pending_d;
  logic               [ MAX_LOADS-1:0][PADDR_W-1:3] load_word_q;
  logic               [ MAX_LOADS-1:0]              load_word_match;
  logic               [      XLEN-1:0]              load_data;
  logic               [      XLEN-1:0]              load_value;

  // Channel slices
  logic                                             ar_in_valid;
  logic                                             ar_in_ready;
  kun_bus_addr_t                                    ar_in;
  logic                                             at_ar_go;
  logic                                             r_out_valid;
  kun_bus_rbeat_t                                   r_out;
  logic                                             r_load;
  logic                                             ar_skid_valid;
  // Only the skid entry's identifier is read
  /* verilator lint_off UNUSEDSIGNAL */
  kun_bus_addr_t                                    ar_skid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             skid_drop;
  logic                                             drop_rsp_q;
  logic               [ DATA_ID_W-1:0]              drop_id_q;
  logic                                             drop_rsp_send;

  // Responses
  logic                                             drsp_valid_q;
  kun_drsp_t                                        drsp_q;
  kun_drsp_t                                        drsp_d;
  logic                                             ld_rsp_valid_q;
  kun_ld_rsp_t                                      ld_rsp_q;
  kun_ld_rsp_t                                      ld_rsp_d;

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------

  always_comb begin
    if (split_i) begin
      load_valid  = sp_ld_valid_i;
      load_req    = sp_ld_i;
      load_device = sp_ld_device_i;
    end else begin
      load_valid  = lock_i && ld_valid_i && !stop_i;
      load_req    = ld_req_i;
      load_device = 1'b0;
    end
  end

  // The engine has at most one read in flight and then waits a full round
  // trip, so giving it priority never starves the loads. No load is taken
  // while a dropped load still owes its answer.
  assign load_room     = (load_count_q != LOAD_CNT_W'(MAX_LOADS)) && !drop_rsp_q;
  assign load_ready    = ar_in_ready && !at_ar_valid_i && load_room;
  assign load_fire     = load_valid && load_ready;
  assign sp_ld_ready_o = split_i && load_ready;
  assign ld_ready_o    = lock_i && load_ready && !stop_i;

  // An atomic read enters only an empty slice, so it is on AR in the next
  // cycle and never waits in the skid entry. A first read is withheld while
  // the reads stop, and the engine drops its access in that cycle.
  assign at_ar_go      = !ar_valid_o && !(stop_i && at_ar_first_i);
  assign at_ar_ready_o = ar_in_ready && at_ar_go;

  // Valid is only raised while the slice is ready, so a request is never
  // withdrawn from the slice input.
  assign ar_in_valid   = ar_in_ready && (at_ar_valid_i ? at_ar_go : (load_valid && load_room));

  always_comb begin
    if (at_ar_valid_i) begin
      ar_in = '{
          id: ATOMIC_ID,
          addr: at_ar_addr_i,
          beats_m1: '0,
          size: at_ar_size_i,
          lock: at_ar_lock_i,
          device: at_ar_device_i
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

  // A lockstep load still in the skid entry when the reads stop was never
  // presented, so it is dropped.
  assign skid_drop = stop_i && ar_skid_valid;

  kun_axi_slice #(
      .WIDTH($bits(kun_bus_addr_t))
  ) u_ar_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (ar_in_valid),
      .in_ready_o  (ar_in_ready),
      .in_data_i   (ar_in),
      .out_valid_o (ar_valid_o),
      .out_ready_i (ar_ready_i),
      .out_data_o  (ar_o),
      .drop_i      (skid_drop),
      .skid_valid_o(ar_skid_valid),
      .skid_data_o (ar_skid)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Every beat leaves the slice in the cycle it reaches the output, so the
  // skid entry stays empty and RREADY stays high from the first cycle after
  // reset. Other responses that meet a load beat wait instead.
  kun_axi_slice #(
      .WIDTH($bits(kun_bus_rbeat_t))
  ) u_r_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (r_valid_i),
      .in_ready_o  (r_ready_o),
      .in_data_i   (r_i),
      .out_valid_o (r_out_valid),
      .out_ready_i (1'b1),
      .out_data_o  (r_out),
      .drop_i      (1'b0),
      .skid_valid_o(),
      .skid_data_o ()
  );

  assign at_r_valid_o = r_out_valid && r_out.id[AXI_ID_W-1];
  assign at_r_data_o  = r_out.data;
  assign at_r_resp_o  = r_out.resp;
  assign r_load       = r_out_valid && !r_out.id[AXI_ID_W-1];
  assign load_done    = r_load;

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
    if (drop_rsp_send) begin
      load_pending_d[drop_id_q] = 1'b0;
    end
    if (load_fire) begin
      load_pending_d[load_req.id] = 1'b1;
    end
    for (int i = 0; i < MAX_LOADS; i++) begin
      load_word_match[i] = load_pending_q[i] && (load_word_q[i] == sp_query_addr_i[PADDR_W-1:3]);
    end
  end

  assign load_hazard_o = |load_word_match;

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
    load_count_d = load_count_q + LOAD_CNT_W'(load_fire) - LOAD_CNT_W'(load_done) -
        LOAD_CNT_W'(drop_rsp_send);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_count_q <= '0;
    end else begin
      load_count_q <= load_count_d;
    end
  end

  assign idle_o = load_count_q == '0;

  // The dropped load is answered with an error that no core sees, in the
  // first cycle without a load beat. It counts as in flight until then.
  assign drop_rsp_send = drop_rsp_q && !load_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_rsp_q <= 1'b0;
    end else if (skid_drop) begin
      drop_rsp_q <= 1'b1;
    end else if (drop_rsp_send) begin
      drop_rsp_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_drop) begin
      drop_id_q <= ar_skid.id[DATA_ID_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Core responses
  // ---------------------------------------------------------------------------

  // A load beat takes the split response port first. The atomic engine holds
  // its response and a fence waits, which ends because nothing passes an
  // atomic or a fence, so only older loads can still return.
  assign at_rsp_ready_o   = !(split_i && r_load);
  assign sp_fence_ready_o = split_i && !at_rsp_i.valid && !r_load;

  always_comb begin
    drsp_d = '0;
    if (split_i && load_done) begin
      drsp_d = '{
          valid: 1'b1,
          id: r_out.id[DATA_ID_W-1:0],
          data: load_value,
          err: r_out.resp[1]
      };
    end else if (split_i && at_rsp_i.valid) begin
      drsp_d = '{valid: 1'b1, id: at_rsp_id_i, data: at_rsp_i.data, err: at_rsp_i.err};
    end else if (sp_fence_valid_i && sp_fence_ready_o) begin
      drsp_d = '{valid: 1'b1, id: sp_fence_id_i, data: '0, err: 1'b0};
    end
  end

  always_comb begin
    ld_rsp_d = '{
        valid: lock_i && load_done,
        id: r_out.id[DATA_ID_W-1:0],
        data: load_value,
        err: r_out.resp[1]
    };
    if (drop_rsp_send) begin
      ld_rsp_d = '{valid: 1'b1, id: drop_id_q, data: '0, err: 1'b1};
    end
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
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(error_without_data, (drsp_o.valid && drsp_o.err) |-> (drsp_o.data == '0), clk_i,
              rst_ni)

  `KUN_ASSERT(loads_bounded, load_count_q <= LOAD_CNT_W'(MAX_LOADS), clk_i, rst_ni)

  `KUN_ASSERT(load_beat_asked, r_load |-> (load_count_q != '0), clk_i, rst_ni)

  `KUN_ASSERT(load_id_free, load_fire |-> !load_pending_q[load_req.id], clk_i, rst_ni)

  `KUN_ASSERT(load_pending_count, $countones(load_pending_q) == 32'(load_count_q), clk_i, rst_ni)

  `KUN_ASSERT(one_response_source, $onehot0({split_i && at_rsp_i.valid && at_rsp_ready_o,
                                             sp_fence_valid_i && sp_fence_ready_o,
                                             split_i && load_done}), clk_i, rst_ni)

  `KUN_ASSERT(drop_only_in_lockstep, skid_drop |-> lock_i, clk_i, rst_ni)

  `KUN_ASSERT(one_dropped_load, skid_drop |-> !drop_rsp_q, clk_i, rst_ni)

  `KUN_ASSERT(drop_answer_alone, drop_rsp_send |-> !load_done, clk_i, rst_ni)

  // Atomic reads
  `KUN_ASSERT(atomic_read_never_in_skid, ar_skid_valid |-> !ar_skid.id[AXI_ID_W-1], clk_i, rst_ni)

  `KUN_ASSERT(
      atomic_read_on_ar_next,
      (ar_in_valid && ar_in_ready && at_ar_valid_i) |=> (ar_valid_o && ar_o.id == ATOMIC_ID),
      clk_i, rst_ni)

  `KUN_ASSERT(no_first_atomic_read_while_stopped,
              (stop_i && at_ar_first_i) |-> !(at_ar_valid_i && ar_in_valid), clk_i, rst_ni)

  `KUN_COVER(load_dropped_from_skid, skid_drop, clk_i, rst_ni)

  `KUN_COVER(drop_answer_waits_for_load_beat, drop_rsp_q && load_done, clk_i, rst_ni)

  `KUN_COVER(atomic_response_waits_for_load, split_i && at_rsp_i.valid && r_load, clk_i, rst_ni)

  `KUN_COVER(atomic_read_waits_for_empty_slice, at_ar_valid_i && ar_valid_o, clk_i, rst_ni)

endmodule
