// =============================================================================
// kun_io.sv
// Drain points, replay buffer and interrupt delivery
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

  // Cycles between the close acknowledge and the first look at the verified
  // state, so that the closed epoch is visible in the checkpoint unit.
  localparam int unsigned SETTLE = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // ---------------------------------------------------------------------------
  // Drain-point sequence
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    IO_IDLE    = 3'd0,
    IO_CLOSE   = 3'd1,
    IO_SETTLE  = 3'd2,
    IO_WAIT    = 3'd3,
    IO_ISSUE   = 3'd4,
    IO_ACCESS  = 3'd5,
    IO_RESPOND = 3'd6
  } io_state_e;

  typedef struct packed {
    logic      valid;
    kun_dreq_t req;
    kun_drsp_t rsp;
  } replay_t;

  io_state_e                state_d;
  io_state_e                state_q;
  kun_dreq_t                held_d;
  kun_dreq_t                held_q;
  logic                     cmp_seen_d;
  logic                     cmp_seen_q;
  logic      [SETTLE_W-1:0] settle_d;
  logic      [SETTLE_W-1:0] settle_q;
  kun_drsp_t                rsp_d;
  kun_drsp_t                rsp_q;
  replay_t                  replay_d;
  replay_t                  replay_q;
  logic                     replay_armed_d;
  logic                     replay_armed_q;
  logic                     hold_irq_d;
  logic                     hold_irq_q;
  logic                     close_after_d;
  logic                     close_after_q;
  logic                     dropped_d;
  logic                     dropped_q;
  kun_err_t                 err_d;
  kun_err_t                 err_q;

  logic                     lockstep;
  logic                     needs_bus;
  logic                     replay_match;
  logic                     replay_differs;

  assign lockstep = (mode_i != MODE_SPLIT);
  assign needs_bus = (held_q.op != DOP_FENCE) && (held_q.op != DOP_FENCE_I);

  // After a resume, the first drain point re-executes the one kept in the
  // replay buffer. Its result is returned without a second access.
  assign replay_match = replay_armed_q && replay_q.valid && (replay_q.req == held_q);
  assign replay_differs = replay_armed_q && replay_q.valid && (replay_q.req != held_q);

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
    state_d        = state_q;
    held_d         = held_q;
    cmp_seen_d     = cmp_seen_q || drain_ok_i;
    settle_d       = settle_q;
    rsp_d          = rsp_q;
    replay_d       = replay_q;
    replay_armed_d = replay_armed_q;
    hold_irq_d     = hold_irq_q;
    close_after_d  = 1'b0;
    dropped_d      = dropped_q;
    err_d          = '0;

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
            rsp_d          = replay_q.rsp;
            replay_armed_d = 1'b0;
            state_d        = IO_RESPOND;
          end else if (replay_differs) begin
            err_d.valid    = 1'b1;
            err_d.cause    = ERR_REPLAY;
            err_d.field    = FLD_NONE;
            err_d.addr     = held_q.addr;
            replay_armed_d = 1'b0;
            state_d        = IO_IDLE;
          end else if (needs_bus) begin
            state_d = IO_ISSUE;
          end else begin
            rsp_d       = '0;
            rsp_d.valid = 1'b1;
            rsp_d.id    = held_q.id;
            state_d     = IO_RESPOND;
          end
        end
      end

      IO_ISSUE: begin
        if (chk_ready_i) begin
          state_d = IO_ACCESS;
        end
      end

      IO_ACCESS: begin
        if (chk_rsp_i.valid && dropped_q) begin
          dropped_d = 1'b0;
          state_d   = IO_IDLE;
        end else if (chk_rsp_i.valid) begin
          rsp_d.valid    = 1'b1;
          rsp_d.id       = held_q.id;
          rsp_d.data     = chk_rsp_i.data;
          rsp_d.err      = chk_rsp_i.err;
          replay_d.valid = 1'b1;
          replay_d.req   = held_q;
          replay_d.rsp   = rsp_d;
          state_d        = IO_RESPOND;
        end
      end

      IO_RESPOND: begin
        if (rsp_ready_i) begin
          rsp_d.valid   = 1'b0;
          close_after_d = 1'b1;
          hold_irq_d    = 1'b0;
          state_d       = IO_IDLE;
        end
      end

      default: state_d = IO_IDLE;
    endcase

    // An entry is released once the epoch after every older one verifies
    if (verified_i.valid && (state_q == IO_IDLE)) begin
      replay_d.valid = 1'b0;
    end

    // Interrupts are held after a resume while a replayed access is pending
    if (resumed_i && replay_q.valid) begin
      replay_armed_d = 1'b1;
      hold_irq_d     = 1'b1;
    end

    // A halt drops the held request and its compare verdict. An access
    // already handed to the bus runs to its end: after a squash its result
    // is dropped, during a quiesce it is kept for replay.
    if (squash_i || quiesce_i) begin
      cmp_seen_d = 1'b0;
    end
    if ((squash_i || quiesce_i) && (state_q != IO_ACCESS) && (state_q != IO_ISSUE)) begin
      state_d = IO_IDLE;
    end else if (squash_i) begin
      dropped_d = 1'b1;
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
      state_q        <= IO_IDLE;
      held_q         <= '0;
      cmp_seen_q     <= 1'b0;
      settle_q       <= '0;
      rsp_q          <= '0;
      replay_q       <= '0;
      replay_armed_q <= 1'b0;
      hold_irq_q     <= 1'b0;
      close_after_q  <= 1'b0;
      dropped_q      <= 1'b0;
      err_q          <= '0;
    end else begin
      state_q        <= state_d;
      held_q         <= held_d;
      cmp_seen_q     <= cmp_seen_d;
      settle_q       <= settle_d;
      rsp_q          <= rsp_d;
      replay_q       <= replay_d;
      replay_armed_q <= replay_armed_d;
      hold_irq_q     <= hold_irq_d;
      close_after_q  <= close_after_d;
      dropped_q      <= dropped_d;
      err_q          <= err_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign req_ready_o   = (state_q == IO_IDLE) && lockstep && live_q;
  assign close_req_o   = (state_q == IO_CLOSE);
  assign close_after_o = close_after_q;
  assign rsp_o         = (state_q == IO_RESPOND) ? rsp_q : '0;
  assign idle_o        = (state_q != IO_ACCESS) && (state_q != IO_ISSUE);
  assign err_o         = err_q;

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

  assign chk_valid_o = (state_q == IO_ISSUE);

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

endmodule
