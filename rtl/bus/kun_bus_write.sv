// =============================================================================
// kun_bus_write.sv
// Data master write channels, write table and write errors
// =============================================================================

module kun_bus_write
  import kun_pkg::*;
  import kun_bus_pkg::*;
#(
    parameter int unsigned AXI_OUTSTANDING = AXI_MAX_OUTSTAND
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            split_i,
    input  logic                            lock_i,
    input  logic                            stop_i,
    // Split-mode stores
    input  logic                            sp_st_valid_i,
    output logic                            sp_st_ready_o,
    input  kun_wr_burst_t                   sp_st_burst_i,
    input  kun_wr_beat_t                    sp_st_beat_i,
    input  logic           [   PADDR_W-1:0] sp_query_addr_i,
    output logic                            word_hazard_o,
    output logic                            writes_done_o,
    // Lockstep write bursts
    input  logic                            wr_burst_valid_i,
    output logic                            wr_burst_ready_o,
    input  kun_wr_burst_t                   wr_burst_i,
    input  logic                            wr_beat_valid_i,
    output logic                            wr_beat_ready_o,
    input  kun_wr_beat_t                    wr_beat_i,
    output kun_wr_done_t                    wr_done_o,
    // Atomic engine
    input  logic                            at_write_busy_i,
    input  logic                            at_aw_valid_i,
    output logic                            at_aw_ready_o,
    input  logic           [   PADDR_W-1:0] at_aw_addr_i,
    input  kun_size_e                       at_aw_size_i,
    input  logic                            at_aw_lock_i,
    input  logic                            at_aw_device_i,
    input  logic                            at_aw_first_i,
    input  logic                            at_w_valid_i,
    output logic                            at_w_ready_o,
    input  logic           [AXI_DATA_W-1:0] at_w_data_i,
    input  logic           [AXI_STRB_W-1:0] at_w_strb_i,
    output logic                            at_b_valid_o,
    output logic           [           1:0] at_b_resp_o,
    output logic                            snoop_valid_o,
    output logic           [   PADDR_W-1:0] snoop_addr_o,
    output logic           [           2:0] snoop_beats_m1_o,
    // Write channels
    output logic                            aw_valid_o,
    input  logic                            aw_ready_i,
    output kun_bus_addr_t                   aw_o,
    output logic                            w_valid_o,
    input  logic                            w_ready_i,
    output kun_bus_wdata_t                  w_o,
    input  logic                            b_valid_i,
    output logic                            b_ready_o,
    input  kun_bus_bbeat_t                  b_i,
    // Errors and status
    output kun_err_t                        err_o,
    input  logic                            err_ready_i,
    output logic                            idle_o,
    output logic                            soc_hold_o,
    output logic                            limit_o
);

  `include "kun_assert.svh"

  localparam int unsigned OUT_CNT_W = $clog2(AXI_OUTSTANDING + 1);
  localparam logic [AXI_ID_W-1:0] WRITE_ID = '0;
  localparam int unsigned BEAT_QUEUE_DEPTH = 4;

  // Plain writes
  logic                                            wt_push_valid;
  logic                                            wt_push_ready;
  kun_wr_burst_t                                   wt_push;
  logic                                            wt_aw_valid;
  logic                                            wt_aw_ready;
  // Only part of each entry is needed at either end
  /* verilator lint_off UNUSEDSIGNAL */
  kun_wr_burst_t                                   wt_aw;
  kun_wr_burst_t                                   wt_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            wt_pop;
  logic                                            wt_empty;
  logic           [                 OUT_CNT_W-1:0] wt_count;
  logic                                            wt_full;
  logic                                            beat_queue_ready;
  logic                                            beat_queue_valid;
  kun_wr_beat_t                                    beat_queue_data;
  logic                                            beat_queue_empty;
  logic           [$clog2(BEAT_QUEUE_DEPTH+1)-1:0] beat_queue_count;
  logic                                            beat_queue_full;
  logic                                            beat_valid;
  logic                                            beat_ready;
  kun_wr_beat_t                                    beat;
  logic           [                 OUT_CNT_W-1:0] w_credit_q;
  logic           [                 OUT_CNT_W-1:0] w_credit_d;

  // Channel slices
  logic                                            aw_in_valid;
  logic                                            aw_in_ready;
  kun_bus_addr_t                                   aw_in;
  logic                                            w_in_valid;
  logic                                            w_in_ready;
  kun_bus_wdata_t                                  w_in;
  logic                                            b_out_valid;
  logic                                            b_out_ready;
  kun_bus_bbeat_t                                  b_out;
  logic                                            b_plain;

  // Responses
  logic                                            wr_done_valid_q;
  kun_wr_done_t                                    wr_done_q;
  kun_wr_done_t                                    wr_done_d;
  logic                                            err_pending_q;
  logic           [                   PADDR_W-1:0] err_addr_q;
  logic                                            err_new;

  // ---------------------------------------------------------------------------
  // Write table and beats
  // ---------------------------------------------------------------------------

  always_comb begin
    if (split_i) begin
      wt_push_valid = sp_st_valid_i && beat_queue_ready;
      wt_push       = sp_st_burst_i;
    end else begin
      wt_push_valid = lock_i && wr_burst_valid_i;
      wt_push       = wr_burst_i;
    end
  end

  assign sp_st_ready_o    = split_i && wt_push_ready && beat_queue_ready;
  assign wr_burst_ready_o = lock_i && wt_push_ready;

  // The engine's reservation watches every burst the table takes
  assign snoop_valid_o    = wt_push_valid && wt_push_ready;
  assign snoop_addr_o     = wt_push.addr;
  assign snoop_beats_m1_o = wt_push.beats_m1;

  kun_bus_wtable #(
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_wtable (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reserve_i   (at_write_busy_i),
      .push_valid_i(wt_push_valid),
      .push_ready_o(wt_push_ready),
      .push_i      (wt_push),
      .aw_valid_o  (wt_aw_valid),
      .aw_ready_i  (wt_aw_ready),
      .aw_o        (wt_aw),
      .pop_i       (wt_pop),
      .head_o      (wt_head),
      .query_addr_i(sp_query_addr_i),
      .hazard_o    (word_hazard_o),
      .count_o     (wt_count),
      .empty_o     (wt_empty)
  );

  assign writes_done_o = wt_empty;

  // A split store's beat waits here for its address to issue
  kun_fifo #(
      .WIDTH($bits(kun_wr_beat_t)),
      .DEPTH(BEAT_QUEUE_DEPTH)
  ) u_beat_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(split_i && sp_st_valid_i && wt_push_ready),
      .push_ready_o(beat_queue_ready),
      .push_data_i (sp_st_beat_i),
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
  // back while the engine waits, so it cannot be starved. The address of an
  // SC is withheld while the reads stop, and the engine drops the SC in that
  // cycle.
  assign wt_full = wt_count == OUT_CNT_W'(AXI_OUTSTANDING);
  assign at_aw_ready_o = aw_in_ready && (w_credit_q == '0) && !wt_full &&
      !(stop_i && at_aw_first_i);
  assign wt_aw_ready = aw_in_ready && !at_aw_valid_i;
  assign aw_in_valid = at_aw_valid_i ? at_aw_ready_o : (wt_aw_valid && aw_in_ready);

  always_comb begin
    if (at_aw_valid_i) begin
      aw_in = '{
          id: ATOMIC_ID,
          addr: at_aw_addr_i,
          beats_m1: '0,
          size: at_aw_size_i,
          lock: at_aw_lock_i,
          device: at_aw_device_i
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (aw_in_valid),
      .in_ready_o  (aw_in_ready),
      .in_data_i   (aw_in),
      .out_valid_o (aw_valid_o),
      .out_ready_i (aw_ready_i),
      .out_data_o  (aw_o),
      .drop_i      (1'b0),
      .skid_valid_o(),
      .skid_data_o ()
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  // Plain beats flow only for bursts whose address has gone ahead
  assign at_w_ready_o = w_in_ready;
  assign beat_ready   = w_in_ready && !at_w_valid_i && (w_credit_q != '0);
  assign w_in_valid   = w_in_ready && (at_w_valid_i || (beat_valid && (w_credit_q != '0)));

  always_comb begin
    if (at_w_valid_i) begin
      w_in = '{data: at_w_data_i, strb: at_w_strb_i, last: 1'b1};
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (w_in_valid),
      .in_ready_o  (w_in_ready),
      .in_data_i   (w_in),
      .out_valid_o (w_valid_o),
      .out_ready_i (w_ready_i),
      .out_data_o  (w_o),
      .drop_i      (1'b0),
      .skid_valid_o(),
      .skid_data_o ()
  );

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  // The engine's responses carry the top identifier bit
  assign at_b_valid_o = b_out_valid && b_out.id[AXI_ID_W-1];
  assign at_b_resp_o  = b_out.resp;

  kun_axi_slice #(
      .WIDTH($bits(kun_bus_bbeat_t))
  ) u_b_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (b_valid_i),
      .in_ready_o  (b_ready_o),
      .in_data_i   (b_i),
      .out_valid_o (b_out_valid),
      .out_ready_i (b_out_ready),
      .out_data_o  (b_out),
      .drop_i      (1'b0),
      .skid_valid_o(),
      .skid_data_o ()
  );

  // A plain response waits while an earlier error is still unreported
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

  assign idle_o = wt_empty && beat_queue_empty && (w_credit_q == '0);

  // ---------------------------------------------------------------------------
  // Hold by the SoC
  // ---------------------------------------------------------------------------

  // Writes outstanding at the port, from the AW handshake to the B handshake.
  // Both flags are registered and describe the cycle before.
  logic [OUT_CNT_W-1:0] port_out_q;
  logic [OUT_CNT_W-1:0] port_out_d;
  logic                 aw_taken;
  logic                 b_taken;
  logic                 soc_hold_q;
  logic                 limit_q;

  assign aw_taken = aw_valid_o && aw_ready_i;
  assign b_taken  = b_valid_i && b_ready_o;

  always_comb begin
    port_out_d = port_out_q;
    if (aw_taken && !b_taken) begin
      port_out_d = port_out_q + 1'b1;
    end else if (!aw_taken && b_taken) begin
      port_out_d = port_out_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_out_q <= '0;
      soc_hold_q <= 1'b0;
      limit_q    <= 1'b0;
    end else begin
      port_out_q <= port_out_d;
      soc_hold_q <= (aw_valid_o && !aw_ready_i) || (w_valid_o && !w_ready_i);
      limit_q    <= port_out_q == OUT_CNT_W'(AXI_OUTSTANDING);
    end
  end

  assign soc_hold_o = soc_hold_q;
  assign limit_o    = limit_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The engine's write counts once its address has left
  `KUN_ASSERT(writes_bounded,
              (32'(wt_count) + 32'(at_write_busy_i && !at_aw_valid_i)) <= AXI_OUTSTANDING, clk_i,
              rst_ni)

  `KUN_ASSERT(port_writes_bounded, port_out_q <= OUT_CNT_W'(AXI_OUTSTANDING), clk_i, rst_ni)

  `KUN_ASSERT(response_for_port_write, b_taken |-> (port_out_q != '0), clk_i, rst_ni)

  `KUN_ASSERT(credit_bounded, w_credit_q <= wt_count, clk_i, rst_ni)

  `KUN_ASSERT(write_response_asked, b_plain |-> !wt_empty, clk_i, rst_ni)

  `KUN_ASSERT(lockstep_writes_from_drain,
              (lock_i && wt_push_valid && wt_push_ready) |-> (wr_burst_valid_i && wr_burst_ready_o),
              clk_i, rst_ni)

  `KUN_ASSERT(lockstep_no_split_store, lock_i |-> !sp_st_valid_i, clk_i, rst_ni)

  `KUN_ASSERT(beat_queue_bounded, beat_queue_full |-> (32'(beat_queue_count) == BEAT_QUEUE_DEPTH),
              clk_i, rst_ni)

  `KUN_ASSERT(no_first_atomic_write_while_stopped,
              (stop_i && at_aw_first_i) |-> !(at_aw_valid_i && aw_in_valid), clk_i, rst_ni)

  `KUN_COVER(atomic_write_behind_plain, at_aw_valid_i && (w_credit_q != '0), clk_i, rst_ni)

endmodule
