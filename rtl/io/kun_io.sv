// =============================================================================
// kun_io.sv
// Drain points, replay buffer and interrupt delivery
// =============================================================================

module kun_io
  import kun_pkg::*;
  import kun_io_pkg::*;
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
    input  logic                            chk_drop_i,
    input  logic                            quiesce_i,
    input  logic                            read_stop_i,
    input  logic                            squash_i,
    input  logic                            resumed_i,
    input  logic                            escalate_i,
    output logic                            idle_o,
    output logic                            replay_hit_o,
    output logic                            replay_pending_o,
    input  logic           [   NUM_IRQ-1:0] irq_sync_i,
    input  logic                            bus_err_irq_i,
    output logic           [CORE_IRQ_W-1:0] lead_irq_o,
    output kun_err_t                        err_o
);

  `include "kun_assert.svh"

  // Cycles between the close acknowledge and the first look at the verified
  // state, so that the closed epoch is visible in the checkpoint unit.
  localparam int unsigned SETTLE = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  function automatic kun_epoch_t next_epoch(input kun_epoch_t epoch);
    kun_epoch_t next;
    next.slot = epoch.slot + 1'b1;
    next.wrap = (epoch.slot == SLOT_W'(NUM_SLOTS - 1)) ? !epoch.wrap : epoch.wrap;
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Drain-point sequence
  // ---------------------------------------------------------------------------

  kun_io_state_e                 state_d;
  kun_io_state_e                 state_q;
  kun_dreq_t                     held_d;
  kun_dreq_t                     held_q;
  logic                          cmp_seen_d;
  logic                          cmp_seen_q;
  logic           [SETTLE_W-1:0] settle_d;
  logic           [SETTLE_W-1:0] settle_q;
  kun_drsp_t                     rsp_d;
  kun_drsp_t                     rsp_q;
  kun_io_replay_t                replay_d;
  kun_io_replay_t                replay_q;
  logic                          pending_d;
  logic                          pending_q;
  logic                          hold_irq_d;
  logic                          hold_irq_q;
  logic                          halted_d;
  logic                          halted_q;
  logic                          close_after_d;
  logic                          close_after_q;
  logic                          replay_hit_d;
  logic                          replay_hit_q;
  kun_epoch_t                    next_verify_d;
  kun_epoch_t                    next_verify_q;
  kun_err_t                      err_d;
  kun_err_t                      err_q;

  logic                          lockstep;
  logic                          needs_bus;
  logic                          stop;
  logic                          issue;
  logic                          keep;
  logic                          result;
  kun_dreq_t                     held_key;
  kun_dreq_t                     replay_key;
  logic                          replay_same;
  logic                          replay_match;
  logic                          replay_differs;
  logic                          replay_done;

  assign lockstep = (mode_i != MODE_SPLIT);
  assign needs_bus = (held_q.op != DOP_FENCE) && (held_q.op != DOP_FENCE_I);

  // From the quiesce to the resume no drain point is taken, answered or
  // issued. An access already handed to the bus runs to its end. The
  // escalation stops io at once and stays until reset, because its squash
  // comes a cycle later and a dropped store can clear a device load's wait
  // in the cycle before the escalation.
  assign stop = quiesce_i || squash_i || halted_q || escalate_i;
  assign issue = chk_valid_o && chk_ready_i;
  assign result = (state_q == IO_ACCESS) && chk_rsp_i.valid;

  // Loads and LR keep every result. An AMO or SC is kept only when its write
  // went through, because otherwise memory is unchanged and the access is
  // issued again when it is re-executed.
  assign keep = ((held_q.op != DOP_AMO) && (held_q.op != DOP_SC)) || chk_rsp_i.wrote;

  // A core gives out data identifiers afresh after a rollback, so the
  // re-executed access is matched on every field but its identifier.
  always_comb begin
    held_key      = held_q;
    held_key.id   = '0;
    replay_key    = replay_q.req;
    replay_key.id = '0;
  end

  assign replay_same = replay_q.valid && (replay_key == held_key);
  assign replay_match = pending_q && replay_same;
  assign replay_differs = pending_q && !replay_same;

  // The replayed access's instruction completes with its last record
  always_comb begin
    replay_done = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      replay_done |= rec_i[lane].valid && rec_i[lane].last && (rec_i[lane].pc == replay_q.req.pc);
    end
  end

  // Older stores a drain point must follow
  always_comb begin
    sb_wait_o      = '0;
    sb_wait_o.addr = held_q.addr;
    unique case (held_q.op)
      DOP_LOAD: sb_wait_o.kind = SBW_DEVICE;
      DOP_AMO, DOP_LR, DOP_SC: sb_wait_o.kind = held_q.rl ? SBW_ALL : SBW_WORD;
      DOP_FENCE: sb_wait_o.kind = (held_q.pred.w || held_q.pred.o) ? SBW_ALL : SBW_NONE;
      DOP_FENCE_I: sb_wait_o.kind = SBW_ALL;
      default: sb_wait_o.kind = SBW_NONE;
    endcase
    if (state_q != IO_WAIT) begin
      sb_wait_o.kind = SBW_NONE;
    end
  end

  // A compare verdict can come before its request reaches io, while the
  // request still waits behind a store in the ingress queue. The verdict is
  // kept until the drain point uses it.
  always_comb begin
    state_d       = state_q;
    held_d        = held_q;
    cmp_seen_d    = cmp_seen_q || drain_ok_i;
    settle_d      = settle_q;
    rsp_d         = rsp_q;
    replay_d      = replay_q;
    pending_d     = pending_q;
    hold_irq_d    = hold_irq_q;
    halted_d      = halted_q;
    close_after_d = 1'b0;
    replay_hit_d  = 1'b0;
    next_verify_d = next_verify_q;
    err_d         = '0;

    if (!stop) begin
      unique case (state_q)
        IO_IDLE: begin
          if (req_valid_i && req_ready_o) begin
            held_d  = req_i;
            state_d = IO_CLOSE;
          end
        end

        IO_CLOSE: begin
          if (close_ack_i) begin
            settle_d = SETTLE_W'(SETTLE);
            state_d  = IO_SETTLE;
          end
        end

        IO_SETTLE: begin
          settle_d = settle_q - SETTLE_W'(1);
          if (settle_q == SETTLE_W'(1)) begin
            state_d = IO_WAIT;
          end
        end

        IO_WAIT: begin
          if (all_verified_i && sb_wait_clear_i && cmp_seen_q) begin
            cmp_seen_d = 1'b0;
            if (replay_match) begin
              rsp_d        = '{valid: 1'b1, id: held_q.id, data: replay_q.data, err: replay_q.err};
              pending_d    = 1'b0;
              replay_hit_d = 1'b1;
              state_d      = IO_RESPOND;
            end else if (replay_differs) begin
              err_d.valid = 1'b1;
              err_d.cause = ERR_REPLAY;
              err_d.field = FLD_NONE;
              err_d.epoch = replay_q.epoch;
              err_d.addr  = held_q.addr;
              halted_d    = 1'b1;
              state_d     = IO_IDLE;
            end else if (needs_bus) begin
              state_d = IO_ISSUE;
            end else begin
              rsp_d   = '{valid: 1'b1, id: held_q.id, data: '0, err: 1'b0};
              state_d = IO_RESPOND;
            end
          end
        end

        IO_ISSUE: begin
          if (issue) begin
            state_d = IO_ACCESS;
          end
        end

        IO_ACCESS: begin
          if (result) begin
            rsp_d   = '{valid: 1'b1, id: held_q.id, data: chk_rsp_i.data, err: chk_rsp_i.err};
            state_d = IO_RESPOND;
          end
        end

        IO_RESPOND: begin
          if (rsp_ready_i) begin
            rsp_d.valid   = 1'b0;
            close_after_d = 1'b1;
            state_d       = IO_IDLE;
          end
        end

        default: state_d = IO_IDLE;
      endcase
    end else begin
      // The drain point is dropped with its compare verdict and presented
      // again by the re-executed instruction. An access on the bus is
      // waited for, and its result goes to no core. The bus drops an access
      // that had sent no read, or for an SC no write address, by the
      // detection cycle, and that access leaves no replay entry.
      cmp_seen_d  = 1'b0;
      rsp_d.valid = 1'b0;
      if ((state_q != IO_ACCESS) || result || chk_drop_i) begin
        state_d = IO_IDLE;
      end
    end

    // Replay entry, released when its epoch verifies
    if (verified_i.valid) begin
      next_verify_d = next_epoch(verified_i.epoch);
      if (verified_i.epoch == replay_q.epoch) begin
        replay_d.valid = 1'b0;
      end
    end
    if (result && keep) begin
      replay_d = '{
          valid: 1'b1,
          epoch: next_verify_q,
          req: held_q,
          data: chk_rsp_i.data,
          err: chk_rsp_i.err
      };
    end

    // Interrupts stay held until the replayed access's instruction has
    // completed. The hold starts at the squash, so that it is in force
    // when the leading core resumes.
    if ((hold_irq_q && !pending_q && replay_done) || !replay_q.valid) begin
      hold_irq_d = 1'b0;
    end
    if (squash_i && replay_q.valid) begin
      pending_d  = 1'b1;
      hold_irq_d = 1'b1;
    end

    if (quiesce_i || squash_i) begin
      halted_d = 1'b1;
    end
    if (resumed_i) begin
      halted_d = 1'b0;
    end

    // Epoch numbers restart at lockstep entry
    if (!lockstep) begin
      replay_d.valid = 1'b0;
      pending_d      = 1'b0;
      hold_irq_d     = 1'b0;
      halted_d       = 1'b0;
      next_verify_d  = '0;
    end
  end

  // The request port opens one cycle after reset, like every core-facing
  // ready of the block.
  logic live_q;

  always_ff @(posedge clk_check_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_check_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= IO_IDLE;
      held_q        <= '0;
      cmp_seen_q    <= 1'b0;
      settle_q      <= '0;
      rsp_q         <= '0;
      replay_q      <= '0;
      pending_q     <= 1'b0;
      hold_irq_q    <= 1'b0;
      halted_q      <= 1'b0;
      close_after_q <= 1'b0;
      replay_hit_q  <= 1'b0;
      next_verify_q <= '0;
      err_q         <= '0;
    end else begin
      state_q       <= state_d;
      held_q        <= held_d;
      cmp_seen_q    <= cmp_seen_d;
      settle_q      <= settle_d;
      rsp_q         <= rsp_d;
      replay_q      <= replay_d;
      pending_q     <= pending_d;
      hold_irq_q    <= hold_irq_d;
      halted_q      <= halted_d;
      close_after_q <= close_after_d;
      replay_hit_q  <= replay_hit_d;
      next_verify_q <= next_verify_d;
      err_q         <= err_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign req_ready_o      = (state_q == IO_IDLE) && lockstep && live_q && !stop;
  assign close_req_o      = (state_q == IO_CLOSE);
  assign close_after_o    = close_after_q && !stop;
  assign rsp_o            = ((state_q == IO_RESPOND) && !stop) ? rsp_q : '0;
  assign idle_o           = (state_q != IO_ACCESS) && (state_q != IO_ISSUE);
  assign replay_hit_o     = replay_hit_q;
  assign replay_pending_o = pending_q;
  assign err_o            = err_q;

  always_comb begin
    chk_req_o      = '0;
    chk_req_o.addr = held_q.addr;
    chk_req_o.size = held_q.size;
    chk_req_o.data = held_q.data;
    chk_req_o.amo  = held_q.amo;
    unique case (held_q.op)
      DOP_AMO: chk_req_o.op = CHK_AMO;
      DOP_LR:  chk_req_o.op = CHK_LR;
      DOP_SC:  chk_req_o.op = CHK_SC;
      default: chk_req_o.op = CHK_DEV_LOAD;
    endcase
  end

  // An access not yet taken by the bus is withdrawn by a quiesce, because
  // its write or read has not started. The read stop withholds it already in
  // the detection cycle, the cycle before the quiesce or the escalation
  // reaches io, so that no device or atomic read starts after detection.
  assign chk_valid_o = (state_q == IO_ISSUE) && !stop && !read_stop_i;

  // ---------------------------------------------------------------------------
  // Interrupt delivery to the leading core
  // ---------------------------------------------------------------------------

  logic [CORE_IRQ_W-1:0] lead_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_irq_q <= '0;
    end else begin
      lead_irq_q <= hold_irq_q ? '0 : {bus_err_irq_i, irq_sync_i};
    end
  end

  assign lead_irq_o = lead_irq_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(issue_after_compare, (state_q == IO_WAIT && state_d == IO_ISSUE) |-> cmp_seen_q,
              clk_check_i, rst_ni)
  `KUN_ASSERT(one_compared_point, drain_ok_i |-> !cmp_seen_q, clk_check_i, rst_ni)
  `KUN_ASSERT(issue_after_verify, (state_q == IO_WAIT && state_d == IO_ISSUE) |-> all_verified_i,
              clk_check_i, rst_ni)
  `KUN_ASSERT(one_response, rsp_o.valid |-> (state_q == IO_RESPOND), clk_check_i, rst_ni)
  `KUN_ASSERT(access_only_when_busy, chk_rsp_i.valid |-> (state_q == IO_ACCESS), clk_check_i,
              rst_ni)
  `KUN_ASSERT(drop_only_when_stopped, chk_drop_i |-> (stop && (state_q == IO_ACCESS)), clk_check_i,
              rst_ni)
  `KUN_ASSERT(drop_or_result, !(chk_drop_i && chk_rsp_i.valid), clk_check_i, rst_ni)

  // Rollback and replay
  `KUN_ASSERT(no_issue_while_stopped, stop |-> !chk_valid_o, clk_check_i, rst_ni)
  `KUN_ASSERT(no_response_while_stopped, stop |-> !rsp_o.valid, clk_check_i, rst_ni)
  `KUN_ASSERT(no_request_while_stopped, stop |-> !req_ready_o, clk_check_i, rst_ni)
  `KUN_ASSERT(no_issue_while_escalated, escalate_i |-> !chk_valid_o, clk_check_i, rst_ni)
  `KUN_ASSERT(pending_has_entry, pending_q |-> replay_q.valid, clk_check_i, rst_ni)
  `KUN_ASSERT(replay_answer_pending,
              (state_q == IO_WAIT && state_d == IO_RESPOND && needs_bus) |-> replay_match,
              clk_check_i, rst_ni)
  `KUN_ASSERT(replay_hit_answered, replay_hit_o |-> (state_q == IO_RESPOND || stop), clk_check_i,
              rst_ni)
  `KUN_ASSERT(no_bus_for_replayed, chk_valid_o |-> !(pending_q && replay_same), clk_check_i, rst_ni)
  `KUN_ASSERT(entry_written_free, (result && keep) |-> !replay_q.valid, clk_check_i, rst_ni)
  `KUN_ASSERT(entry_freed_by_own_epoch,
              (verified_i.valid && replay_q.valid) |-> (verified_i.epoch == replay_q.epoch),
              clk_check_i, rst_ni)
  `KUN_ASSERT(entry_is_target,
              (squash_i && halted_q && replay_q.valid) |-> (replay_q.epoch == next_verify_q),
              clk_check_i, rst_ni)
  `KUN_ASSERT(irq_held, hold_irq_q |=> (lead_irq_o == '0), clk_i, rst_ni)

  `KUN_COVER(quiesce_on_access, quiesce_i && (state_q == IO_ACCESS), clk_check_i, rst_ni)
  `KUN_COVER(replay_hit, replay_hit_o, clk_check_i, rst_ni)
  `KUN_COVER(escalate_on_wait, escalate_i && (state_q == IO_WAIT), clk_check_i, rst_ni)
  `KUN_COVER(escalate_on_access, escalate_i && (state_q == IO_ACCESS), clk_check_i, rst_ni)
  `KUN_COVER(access_dropped, chk_drop_i, clk_check_i, rst_ni)

endmodule
