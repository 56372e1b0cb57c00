// =============================================================================
// kun_signature.sv
// Per-core epoch signatures, pairing and watchdog
// =============================================================================

module kun_signature
  import kun_pkg::*;
  import kun_signature_pkg::*;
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

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------

  logic                  lockstep;
  logic                  lead_close;
  logic                  trail_close;
  kun_signature_closed_t lead_closed;
  kun_signature_closed_t trail_closed;
  kun_epoch_t            lead_open_epoch;

  assign lockstep = (mode_i != MODE_SPLIT);

  kun_sig_engine u_lead (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .count_load_i (count_load_i),
      .target_i     (target_i),
      .rec_i        (lead_rec_i),
      .boundary_i   (boundary_i),
      .count_o      (lead_count_o),
      .open_epoch_o (lead_open_epoch),
      .close_valid_o(lead_close),
      .close_epoch_o(lead_closed.epoch),
      .close_crc_o  (lead_closed.crc)
  );

  kun_sig_engine u_trail (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .count_load_i (count_load_i),
      .target_i     (target_i),
      .rec_i        (trail_rec_i),
      .boundary_i   (boundary_i),
      .count_o      (trail_count_o),
      .open_epoch_o (),
      .close_valid_o(trail_close),
      .close_epoch_o(trail_closed.epoch),
      .close_crc_o  (trail_closed.crc)
  );

  // ---------------------------------------------------------------------------
  // Retirement count order
  // ---------------------------------------------------------------------------

  localparam int unsigned COUNT_HALF = RET_CNT_W / 2;

  logic       [  COUNT_HALF:0] gap_low;
  logic       [COUNT_HALF-1:0] gap_high;
  logic       [COUNT_HALF-1:0] gap_high_borrow;
  logic       [ RET_CNT_W-1:0] gap_q;
  logic                        gap_live_q;
  kun_epoch_t                  gap_epoch_q;
  logic                        trail_ahead;

  // Trailing minus leading count, wrapped. The high half is formed for both
  // values of the low half's borrow and picked by it, so no carry chain
  // spans the whole count.
  assign gap_low = {1'b0, trail_count_o[COUNT_HALF-1:0]} - {1'b0, lead_count_o[COUNT_HALF-1:0]};
  assign gap_high = trail_count_o[RET_CNT_W-1:COUNT_HALF] - lead_count_o[RET_CNT_W-1:COUNT_HALF];
  assign gap_high_borrow = trail_count_o[RET_CNT_W-1:COUNT_HALF] +
                           ~lead_count_o[RET_CNT_W-1:COUNT_HALF];

  // A gap formed in a flush or count-load cycle still holds the old counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q       <= '0;
      gap_live_q  <= 1'b0;
      gap_epoch_q <= '0;
    end else begin
      gap_q       <= {gap_low[COUNT_HALF] ? gap_high_borrow : gap_high, gap_low[COUNT_HALF-1:0]};
      gap_live_q  <= lockstep && !flush_i && !count_load_i;
      gap_epoch_q <= lead_open_epoch;
    end
  end

  // Both cores run the same stream and the trailing one SKEW cycles later,
  // so its count can never pass the leading count. When it does, a last bit
  // was lost from the leading stream or added to the trailing one.
  assign trail_ahead = gap_live_q && lockstep && (gap_q != '0) && !gap_q[RET_CNT_W-1];

  // ---------------------------------------------------------------------------
  // Closed epochs waiting for their partner
  // ---------------------------------------------------------------------------

  logic                                lead_waiting;
  logic                                trail_waiting;
  logic                                pair;
  kun_signature_closed_t               lead_head;
  kun_signature_closed_t               trail_head;
  kun_signature_entry_t                lead_push;
  kun_signature_entry_t                trail_push;
  kun_signature_entry_t                lead_pop;
  kun_signature_entry_t                trail_pop;
  logic                                lead_push_ready;
  logic                                trail_push_ready;
  logic                  [STAMP_W-1:0] now_q;
  logic                  [STAMP_W-1:0] due;

  // Cycle stamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + STAMP_W'(1);
    end
  end

  // Each close, leading or trailing, carries the first cycle in which its
  // partner is late. The stamp is one bit wider than CRC_WATCHDOG, so the
  // sign of the wrapped difference is exact until a head has been late for
  // 2**16 cycles. A head that late always follows one whose watchdog has
  // already fired.
  assign due               = now_q + STAMP_W'(cfg_i.crc_watchdog) + STAMP_W'(1);
  assign lead_push.closed  = lead_closed;
  assign lead_push.due     = due;
  assign trail_push.closed = trail_closed;
  assign trail_push.due    = due;
  assign lead_head         = lead_pop.closed;
  assign trail_head        = trail_pop.closed;

  kun_fifo #(
      .WIDTH($bits(kun_signature_entry_t)),
      .DEPTH(NUM_SLOTS)
  ) u_lead_closed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i || count_load_i),
      .push_valid_i(lead_close),
      .push_ready_o(lead_push_ready),
      .push_data_i (lead_push),
      .pop_valid_o (lead_waiting),
      .pop_ready_i (pair),
      .pop_data_o  (lead_pop),
      .count_o     (),
      .empty_o     (),
      .full_o      ()
  );

  kun_fifo #(
      .WIDTH($bits(kun_signature_entry_t)),
      .DEPTH(NUM_SLOTS)
  ) u_trail_closed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i || count_load_i),
      .push_valid_i(trail_close),
      .push_ready_o(trail_push_ready),
      .push_data_i (trail_push),
      .pop_valid_o (trail_waiting),
      .pop_ready_i (pair),
      .pop_data_o  (trail_pop),
      .count_o     (),
      .empty_o     (),
      .full_o      ()
  );

  assign pair = lead_waiting && trail_waiting;

  // ---------------------------------------------------------------------------
  // Verdicts and watchdog
  // ---------------------------------------------------------------------------

  logic                          pair_live;
  logic            [STAMP_W-1:0] lead_late_by;
  logic            [STAMP_W-1:0] trail_late_by;
  logic                          lead_overdue;
  logic                          trail_overdue;
  logic                          one_waiting;
  logic                          head_overdue;
  kun_epoch_t                    waiting_epoch;
  logic                          watchdog_fired_q;
  logic                          discard;
  logic                          watchdog_fire;
  logic                          order_fired_q;
  logic                          order_fire;
  logic                          match;
  kun_sig_result_t               result_q;
  kun_err_t                      err_q;

  assign match         = (lead_head.crc == trail_head.crc) && (lead_head.epoch == trail_head.epoch);
  assign lead_late_by  = now_q - lead_pop.due;
  assign trail_late_by = now_q - trail_pop.due;
  assign lead_overdue  = lead_waiting && !lead_late_by[STAMP_W-1];
  assign trail_overdue = trail_waiting && !trail_late_by[STAMP_W-1];

  // Only one head can wait alone, because a pair leaves both queues at once
  assign one_waiting   = lead_waiting ^ trail_waiting;
  assign waiting_epoch = lead_waiting ? lead_head.epoch : trail_head.epoch;
  assign head_overdue  = (lead_overdue || trail_overdue) && lockstep;

  // A pair at the heads in a flush or count-load cycle belongs to the epochs
  // being discarded, so it gives no verdict.
  assign pair_live     = pair && lockstep && !flush_i && !count_load_i;

  // A count-order error waits for a cycle free of any other verdict
  assign discard       = flush_i || count_load_i;
  assign watchdog_fire = one_waiting && head_overdue && !watchdog_fired_q && !discard;
  assign order_fire    = trail_ahead && !order_fired_q && !pair_live && !watchdog_fire && !discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_fired_q <= 1'b0;
      order_fired_q    <= 1'b0;
      result_q         <= '0;
      err_q            <= '0;
    end else begin
      result_q       <= '0;
      err_q          <= '0;
      result_q.valid <= pair_live;
      result_q.epoch <= lead_head.epoch;
      result_q.match <= match;

      if (pair_live && !match) begin
        err_q.valid <= 1'b1;
        err_q.cause <= ERR_CRC;
        err_q.field <= FLD_SIGNATURE;
        err_q.epoch <= lead_head.epoch;
      end

      // Once per signature of either core still unpaired at its due cycle
      if (flush_i || count_load_i || !one_waiting) begin
        watchdog_fired_q <= 1'b0;
      end else if (head_overdue && !watchdog_fired_q) begin
        watchdog_fired_q <= 1'b1;
        err_q.valid      <= 1'b1;
        err_q.cause      <= ERR_WATCHDOG;
        err_q.field      <= FLD_NONE;
        err_q.epoch      <= waiting_epoch;
      end

      // Once per count load, with the leading core's open epoch. A flush
      // leaves the counts apart until the count load that follows it, so it
      // holds the check off until then.
      if (count_load_i) begin
        order_fired_q <= 1'b0;
      end else if (flush_i) begin
        order_fired_q <= 1'b1;
      end else if (order_fire) begin
        order_fired_q <= 1'b1;
        err_q.valid   <= 1'b1;
        err_q.cause   <= ERR_CRC;
        err_q.field   <= FLD_SIGNATURE;
        err_q.epoch   <= gap_epoch_q;
      end
    end
  end

  assign result_o = result_q;
  assign err_o    = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(lead_queue_never_full, lead_close |-> lead_push_ready, clk_i, rst_ni)
  `KUN_ASSERT(trail_queue_never_full, trail_close |-> trail_push_ready, clk_i, rst_ni)
  `KUN_ASSERT(no_verdict_after_flush,
              (flush_i || count_load_i) |=> !(result_o.valid || err_o.valid), clk_i, rst_ni)
  `KUN_ASSERT(one_verdict_kind,
              !(result_q.valid && result_q.match && err_q.valid && (err_q.cause == ERR_CRC)),
              clk_i, rst_ni)

  // Watchdog
`ifndef SYNTHESIS
  logic       watchdog_error;
  logic       lead_waiting_q;
  logic       trail_waiting_q;
  kun_epoch_t lead_epoch_q;
  kun_epoch_t trail_epoch_q;

  assign watchdog_error = err_o.valid && (err_o.cause == ERR_WATCHDOG);

  // Heads as seen in the cycle before an error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_waiting_q  <= 1'b0;
      trail_waiting_q <= 1'b0;
      lead_epoch_q    <= '0;
      trail_epoch_q   <= '0;
    end else begin
      lead_waiting_q  <= lead_waiting;
      trail_waiting_q <= trail_waiting;
      lead_epoch_q    <= lead_head.epoch;
      trail_epoch_q   <= trail_head.epoch;
    end
  end
`endif

  `KUN_ASSERT(lone_overdue_head_reported,
              (one_waiting && head_overdue && !flush_i && !count_load_i) |=> watchdog_fired_q,
              clk_i, rst_ni)
  `KUN_ASSERT(watchdog_once_per_head, watchdog_error |-> $rose(watchdog_fired_q), clk_i, rst_ni)
  `KUN_ASSERT(watchdog_needs_lone_head, watchdog_error |-> $past(one_waiting && head_overdue),
              clk_i, rst_ni)
  `KUN_ASSERT(watchdog_fire_matches, watchdog_error |-> $past(watchdog_fire), clk_i, rst_ni)
  `KUN_ASSERT(lead_watchdog_epoch,
              (watchdog_error && lead_waiting_q) |-> (err_o.epoch == lead_epoch_q), clk_i, rst_ni)
  `KUN_ASSERT(trail_watchdog_epoch,
              (watchdog_error && trail_waiting_q) |-> (err_o.epoch == trail_epoch_q), clk_i, rst_ni)

  // Count order
`ifndef SYNTHESIS
  logic pair_live_q;
  logic order_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_live_q <= 1'b0;
    end else begin
      pair_live_q <= pair_live;
    end
  end

  assign order_error = err_o.valid && (err_o.cause == ERR_CRC) && !pair_live_q;
`endif

  `KUN_ASSERT(gap_exact, gap_q == $past(trail_count_o - lead_count_o), clk_i, rst_ni)
  `KUN_ASSERT(order_needs_lockstep, order_fire |-> lockstep, clk_i, rst_ni)
  `KUN_ASSERT(order_reported, order_fire |=> (order_error && (err_o.field == FLD_SIGNATURE)),
              clk_i, rst_ni)
  `KUN_ASSERT(order_epoch, order_error |-> (err_o.epoch == $past(gap_epoch_q)), clk_i, rst_ni)
  `KUN_ASSERT(order_once_per_load, (order_fired_q && !count_load_i) |=> order_fired_q, clk_i,
              rst_ni)
  `KUN_ASSERT(order_off_after_flush, (flush_i && !count_load_i) |=> !order_fire, clk_i, rst_ni)
  `KUN_ASSERT(
      order_waits_only_for_verdict,
      (trail_ahead && !order_fired_q && !discard && !order_fire) |-> (pair_live || watchdog_fire),
      clk_i, rst_ni)

endmodule
