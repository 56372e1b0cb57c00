// =============================================================================
// kun_rollback_seq.sv
// Start-up, mode changes, rollback and escalation
// =============================================================================

module kun_rollback_seq
  import kun_pkg::*;
  import kun_rollback_seq_pkg::*;
#(
    parameter int unsigned SHADOW_CSRS = NUM_CSR,
    localparam int unsigned SHADOW_ENTRIES = NUM_INT + NUM_FP + SHADOW_CSRS
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  kun_cfg_t                             cfg_i,
    input  logic                                 start_i,
    input  kun_err_t           [NUM_ERR_SRC-2:0] err_i,
    input  kun_verified_t                        verified_i,
    input  logic                                 mode_switch_i,
    input  logic                                 replay_pending_i,
    output kun_mode_e                            mode_o,
    output logic               [     SKEW_W-1:0] skew_o,
    output logic                                 mode_busy_o,
    output kun_restore_t       [  NUM_CORES-1:0] core_restore_o,
    input  logic               [  NUM_CORES-1:0] core_halt_ack_i,
    input  logic               [  NUM_CORES-1:0] core_inv_ack_i,
    input  logic               [  NUM_CORES-1:0] bus_rd_idle_i,
    input  logic               [  NUM_CORES-1:0] bus_wr_idle_i,
    input  logic               [  NUM_CORES-1:0] core_held_i,
    input  logic                                 lead_retire_i,
    input  logic                                 sb_empty_i,
    input  logic                                 all_verified_i,
    input  logic                                 io_idle_i,
    input  kun_target_t                          target_i,
    input  logic               [       XLEN-1:0] shadow_pc_i,
    input  kun_rest_wr_lanes_t                   rest_wr_i,
    input  logic                                 restore_done_i,
    output logic                                 restore_start_o,
    output logic                                 shadow_init_o,
    output logic                                 freeze_o,
    output logic                                 squash_o,
    output logic                                 flush_o,
    output logic                                 quiesce_o,
    output logic                                 policy_stop_o,
    output logic                                 resumed_o,
    output logic                                 rollback_o,
    output logic                                 read_stop_o,
    output logic                                 rollback_start_o,
    output logic                                 wake_all_o,
    output logic                                 count_load_o,
    output logic                                 epoch_entry_o,
    output logic                                 close_req_o,
    input  logic                                 close_ack_i,
    output logic                                 escalate_o,
    output logic                                 retry_spent_o,
    output kun_err_t                             err_o
);

  `include "kun_assert.svh"

  localparam int unsigned LEAD = 0;
  localparam int unsigned WR_STEPS = (SHADOW_ENTRIES + NUM_LANES - 1) / NUM_LANES;
  localparam int unsigned WR_STEP_W = $clog2(WR_STEPS + 1);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------

  kun_rollback_seq_state_e                 state_d;
  kun_rollback_seq_state_e                 state_q;
  kun_mode_e                               mode_d;
  kun_mode_e                               mode_q;
  logic                    [   SKEW_W-1:0] skew_d;
  logic                    [   SKEW_W-1:0] skew_q;
  logic                    [NUM_CORES-1:0] halt_d;
  logic                    [NUM_CORES-1:0] halt_q;
  logic                                    drain_d;
  logic                                    drain_q;
  logic                    [WR_STEP_W-1:0] step_d;
  logic                    [WR_STEP_W-1:0] step_q;
  logic                    [NUM_CORES-1:0] inv_seen_d;
  logic                    [NUM_CORES-1:0] inv_seen_q;
  logic                                    escalate_d;
  logic                                    escalate_q;

  // Rollback progress
  logic                                    inv_given_d;
  logic                                    inv_given_q;
  logic                                    done_seen_d;
  logic                                    done_seen_q;
  logic                                    detect_q;
  logic                                    target_check_q;
  logic                    [          1:0] late_count_q;
  logic                    [          1:0] retry_report_q;
  logic                                    rollback_start_q;

  // One-cycle strobes
  logic                                    pc_split_d;
  logic                                    pc_lock_d;
  logic                                    pc_exit_d;
  logic                                    pc_restore_d;
  logic                                    inv_d;
  logic                                    shadow_init_d;
  logic                                    epoch_entry_d;
  logic                                    count_load_d;
  logic                                    squash_d;
  logic                                    timeout_d;
  logic                                    retry_err_d;
  logic                                    detect_d;
  logic                                    rollback_start_d;
  logic                                    restore_start_d;
  logic                                    resumed_d;

  // ---------------------------------------------------------------------------
  // Error classes
  // ---------------------------------------------------------------------------

  logic                                    mismatch;
  logic                                    fatal_lockstep;
  logic                                    fatal_any;
  logic                                    lockstep;
  logic                                    rolling_back;
  logic                                    can_roll_back;
  logic                                    retry_spent;
  logic                                    target_mode_1;

  assign lockstep = (mode_q != MODE_SPLIT);
  assign rolling_back = (state_q == SEQ_RB_QUIESCE) || (state_q == SEQ_RB_LOAD) ||
                        (state_q == SEQ_RB_RESTORE);

  // In mode 2 a mismatch starts a rollback from lockstep operation and from
  // every step of the exit, and joins one in progress. Every other mismatch
  // in a lockstep mode escalates, and fatal errors escalate at once. A
  // mismatch in the cycle of the boundary at which mode 1 takes effect
  // escalates too, because the rollback would run in mode 1.
  logic switch_to_detect;

  assign switch_to_detect = (state_q == SEQ_RUN_LOCK) && (cfg_i.mode_req == MODE_DETECT) &&
                            mode_switch_i;
  assign can_roll_back = (mode_q == MODE_ROLLBACK) && !switch_to_detect &&
                         ((state_q == SEQ_RUN_LOCK) || (state_q == SEQ_EXIT_HALT) ||
                          (state_q == SEQ_EXIT_CLOSE) || (state_q == SEQ_EXIT_DRAIN));

  // Lockstep entry clears the retry count
  kun_rollback_seq_retry u_retry (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .err_i           (err_i),
      .verified_i      (verified_i),
      .rolling_back_i  (rolling_back),
      .entry_i         (shadow_init_d),
      .detect_i        (detect_d),
      .detected_i      (detect_q),
      .mismatch_o      (mismatch),
      .fatal_lockstep_o(fatal_lockstep),
      .fatal_any_o     (fatal_any),
      .retry_spent_o   (retry_spent)
  );

  // ---------------------------------------------------------------------------
  // Acknowledge timeouts and quiesce
  // ---------------------------------------------------------------------------

  // Each core's timer starts at its own halt_req of the current halt, which
  // for the trailing core in lockstep is SKEW cycles after the leading one.
  // An acknowledge counts only once that halt_req has been high for a cycle.
  // The timers sit with the restore ports, and a change of state clears them.
  logic                 bus_idle;
  logic                 halt_wait;
  logic                 inv_wait;
  logic                 wait_restart;
  logic [NUM_CORES-1:0] halt_acked;
  logic [NUM_CORES-1:0] ack_expired;
  logic                 halt_line_full;

  assign bus_idle = &bus_rd_idle_i && &bus_wr_idle_i;
  assign wait_restart = (state_d != state_q);

  // Quiesce floor and the leading core's last records
  logic drained;
  logic settled;

  kun_rollback_seq_settle u_settle (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .detect_i     (detect_d),
      .quiesce_i    (quiesce_o),
      .lead_retire_i(lead_retire_i),
      .drained_o    (drained),
      .settled_o    (settled)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d          = state_q;
    mode_d           = mode_q;
    skew_d           = skew_q;
    halt_d           = halt_q;
    drain_d          = drain_q;
    step_d           = step_q;
    inv_seen_d       = inv_seen_q | core_inv_ack_i;
    escalate_d       = escalate_q;
    inv_given_d      = inv_given_q;
    done_seen_d      = done_seen_q;
    pc_split_d       = 1'b0;
    pc_lock_d        = 1'b0;
    pc_exit_d        = 1'b0;
    pc_restore_d     = 1'b0;
    inv_d            = 1'b0;
    shadow_init_d    = 1'b0;
    epoch_entry_d    = 1'b0;
    count_load_d     = 1'b0;
    squash_d         = 1'b0;
    timeout_d        = 1'b0;
    retry_err_d      = 1'b0;
    detect_d         = 1'b0;
    rollback_start_d = 1'b0;
    restore_start_d  = 1'b0;
    resumed_d        = 1'b0;
    halt_wait        = 1'b0;
    inv_wait         = 1'b0;

    unique case (state_q)
      // The cores are halted since reset without drain, and halt_drain may
      // not change while halt_req is high, so a lockstep START keeps it clear
      SEQ_RESET_HALT: begin
        if (start_i) begin
          skew_d = cfg_i.skew;
          if (cfg_i.mode_req == MODE_SPLIT) begin
            state_d = SEQ_SPLIT_ACK;
          end else begin
            state_d = SEQ_ENTRY_HALT;
          end
        end
      end

      // Split start and split running
      SEQ_SPLIT_ACK: begin
        halt_wait = 1'b1;
        if (&halt_acked) begin
          pc_split_d = 1'b1;
          state_d    = SEQ_SPLIT_LOAD;
        end
      end

      SEQ_SPLIT_LOAD: begin
        halt_d  = '0;
        mode_d  = MODE_SPLIT;
        state_d = SEQ_RUN_SPLIT;
      end

      SEQ_RUN_SPLIT: begin
        if (cfg_i.mode_req != MODE_SPLIT) begin
          skew_d  = cfg_i.skew;
          halt_d  = '1;
          drain_d = 1'b1;
          state_d = SEQ_ENTRY_HALT;
        end
      end

      // Lockstep entry
      SEQ_ENTRY_HALT: begin
        halt_d    = '1;
        halt_wait = 1'b1;
        if (&halt_acked) begin
          state_d = SEQ_ENTRY_DRAIN;
        end
      end

      // From split mode the trailing halt_req moves to the skew line with the
      // mode, so the line must hold SKEW cycles of the new halt by then. Cores
      // that acknowledge at once get here before that at SKEW 4.
      SEQ_ENTRY_DRAIN: begin
        if (bus_idle && halt_line_full) begin
          mode_d        = cfg_i.mode_req;
          shadow_init_d = 1'b1;
          epoch_entry_d = 1'b1;
          step_d        = '0;
          state_d       = SEQ_ENTRY_INIT;
        end
      end

      SEQ_ENTRY_INIT: begin
        count_load_d = 1'b1;
        state_d      = SEQ_ENTRY_WRITE;
      end

      SEQ_ENTRY_WRITE: begin
        step_d = step_q + WR_STEP_W'(1);
        if (step_q == WR_STEP_W'(WR_STEPS - 1)) begin
          pc_lock_d  = 1'b1;
          inv_d      = 1'b1;
          inv_seen_d = '0;
          state_d    = SEQ_ENTRY_INV;
        end
      end

      SEQ_ENTRY_INV: begin
        inv_wait = 1'b1;
        if (&inv_seen_q) begin
          drain_d = 1'b0;
          halt_d  = '0;
          state_d = SEQ_RUN_LOCK;
        end
      end

      // Lockstep running, with a switch between modes 1 and 2 taking effect
      // at the boundary the checkpoint unit marks. The exit waits while a
      // replay entry is owed to a re-executed access.
      SEQ_RUN_LOCK: begin
        if ((cfg_i.mode_req == MODE_SPLIT) && !replay_pending_i) begin
          halt_d  = '1;
          drain_d = 1'b1;
          state_d = SEQ_EXIT_HALT;
        end else if ((cfg_i.mode_req != MODE_SPLIT) && (cfg_i.mode_req != mode_q) &&
                     mode_switch_i) begin
          mode_d = cfg_i.mode_req;
        end
      end

      // The cores stop first, so the epoch closed next holds every
      // instruction they completed.
      SEQ_EXIT_HALT: begin
        halt_wait = 1'b1;
        if (&halt_acked) begin
          state_d = SEQ_EXIT_CLOSE;
        end
      end

      SEQ_EXIT_CLOSE: begin
        if (close_ack_i) begin
          state_d = SEQ_EXIT_DRAIN;
        end
      end

      SEQ_EXIT_DRAIN: begin
        if (all_verified_i && sb_empty_i && bus_idle && io_idle_i) begin
          pc_exit_d = 1'b1;
          state_d   = SEQ_EXIT_LOAD;
        end
      end

      SEQ_EXIT_LOAD: begin
        mode_d  = MODE_SPLIT;
        drain_d = 1'b0;
        halt_d  = '0;
        state_d = SEQ_RUN_SPLIT;
      end

      // Rollback: both cores halted, set 0 reads and an issued device
      // access finished, and the leading core's last records settled.
      // Verified stores keep draining, so writes are not waited for.
      SEQ_RB_QUIESCE: begin
        halt_wait = 1'b1;
        if (&halt_acked && bus_rd_idle_i[LEAD] && io_idle_i && settled) begin
          squash_d        = 1'b1;
          restore_start_d = 1'b1;
          state_d         = SEQ_RB_LOAD;
        end
      end

      SEQ_RB_LOAD: begin
        count_load_d = 1'b1;
        inv_given_d  = 1'b0;
        done_seen_d  = 1'b0;
        state_d      = SEQ_RB_RESTORE;
      end

      // The walk's writes go to both cores as they come. The invalidate
      // goes out with the second write cycle and the PC after the last one.
      SEQ_RB_RESTORE: begin
        inv_wait = inv_given_q;
        if (rest_wr_i[0].valid && !inv_given_q) begin
          inv_d       = 1'b1;
          inv_seen_d  = '0;
          inv_given_d = 1'b1;
        end
        if (restore_done_i) begin
          pc_restore_d = 1'b1;
          done_seen_d  = 1'b1;
        end
        if (done_seen_q && inv_given_q && &inv_seen_q) begin
          halt_d    = '0;
          resumed_d = 1'b1;
          state_d   = SEQ_RUN_LOCK;
        end
      end

      SEQ_ESCALATED: begin
        halt_d  = '1;
        drain_d = 1'b0;
      end

      default: state_d = SEQ_RESET_HALT;
    endcase

    // Detection in mode 2. The halt does not wait for the retry check, which
    // only chooses between rollback and escalation.
    if (mismatch && can_roll_back && !fatal_any && !fatal_lockstep && !(|ack_expired) &&
        !escalate_q) begin
      halt_d       = '1;
      drain_d      = 1'b0;
      pc_split_d   = 1'b0;
      pc_lock_d    = 1'b0;
      pc_exit_d    = 1'b0;
      pc_restore_d = 1'b0;
      if (retry_spent) begin
        retry_err_d = 1'b1;
      end else begin
        detect_d = 1'b1;
        state_d  = SEQ_RB_QUIESCE;
      end
    end

    // The target is taken two cycles after detection, once verification has
    // stopped. One opened in mode 1 keeps no undo log, so the rollback turns
    // into an escalation there.
    target_mode_1 = target_check_q && !target_i.logged;

    // Escalation overrides every state
    if ((fatal_any || (fatal_lockstep && lockstep) ||
         (mismatch && lockstep && !detect_d && !rolling_back) || target_mode_1 ||
         |ack_expired) && !escalate_q) begin
      escalate_d      = 1'b1;
      squash_d        = 1'b1;
      halt_d          = '1;
      drain_d         = 1'b0;
      timeout_d       = |ack_expired;
      state_d         = SEQ_ESCALATED;

      // A rollback or mode change in progress ends here
      restore_start_d = 1'b0;
      resumed_d       = 1'b0;
      pc_split_d      = 1'b0;
      pc_lock_d       = 1'b0;
      pc_exit_d       = 1'b0;
      pc_restore_d    = 1'b0;
      inv_d           = 1'b0;
      mode_d          = mode_q;
      shadow_init_d   = 1'b0;
      epoch_entry_d   = 1'b0;
      count_load_d    = 1'b0;
    end

    // An epoch opened in mode 1 can only leave the live set before the target
    // is taken, so a rollback whose oldest epoch at detection was logged is
    // counted at once. Any other is counted once its target is known.
    rollback_start_d = (detect_d && target_i.logged) ||
                       (late_count_q[1] && target_i.logged && !escalate_d);
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------

  logic     pc_split_q;
  logic     pc_lock_q;
  logic     pc_exit_q;
  logic     pc_restore_q;
  logic     inv_q;
  logic     shadow_init_q;
  logic     epoch_entry_q;
  logic     count_load_q;
  logic     squash_q;
  logic     restore_start_q;
  logic     rb_squash_q;
  logic     resumed_q;
  kun_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= SEQ_RESET_HALT;
      mode_q           <= MODE_SPLIT;
      skew_q           <= SKEW_W'(2);
      halt_q           <= '1;
      drain_q          <= 1'b0;
      step_q           <= '0;
      inv_seen_q       <= '0;
      escalate_q       <= 1'b0;
      inv_given_q      <= 1'b0;
      done_seen_q      <= 1'b0;
      pc_split_q       <= 1'b0;
      pc_lock_q        <= 1'b0;
      pc_exit_q        <= 1'b0;
      pc_restore_q     <= 1'b0;
      inv_q            <= 1'b0;
      shadow_init_q    <= 1'b0;
      epoch_entry_q    <= 1'b0;
      count_load_q     <= 1'b0;
      squash_q         <= 1'b0;
      detect_q         <= 1'b0;
      target_check_q   <= 1'b0;
      late_count_q     <= '0;
      retry_report_q   <= '0;
      rollback_start_q <= 1'b0;
      restore_start_q  <= 1'b0;
      rb_squash_q      <= 1'b0;
      resumed_q        <= 1'b0;
      err_q            <= '0;
    end else begin
      state_q          <= state_d;
      mode_q           <= mode_d;
      skew_q           <= skew_d;
      halt_q           <= halt_d;
      drain_q          <= drain_d;
      step_q           <= step_d;
      inv_seen_q       <= inv_seen_d;
      escalate_q       <= escalate_d;
      inv_given_q      <= inv_given_d;
      done_seen_q      <= done_seen_d;
      pc_split_q       <= pc_split_d;
      pc_lock_q        <= pc_lock_d;
      pc_exit_q        <= pc_exit_d;
      pc_restore_q     <= pc_restore_d;
      inv_q            <= inv_d;
      shadow_init_q    <= shadow_init_d;
      epoch_entry_q    <= epoch_entry_d;
      count_load_q     <= count_load_d;
      squash_q         <= squash_d && escalate_d;
      detect_q         <= detect_d;
      target_check_q   <= detect_q;
      late_count_q     <= {late_count_q[0], detect_d && !target_i.logged};
      retry_report_q   <= {retry_report_q[0], retry_err_d};
      rollback_start_q <= rollback_start_d;
      restore_start_q  <= restore_start_d;
      rb_squash_q      <= squash_d && !escalate_d;
      resumed_q        <= resumed_d;
      err_q            <= '0;

      // The retry-limit report waits for the target, taken two cycles after
      // detection, to carry its epoch. Nothing else is reported after the
      // escalation, so the two never meet.
      if (timeout_d) begin
        err_q.valid <= 1'b1;
        err_q.cause <= ERR_ACK_TIMEOUT;
      end else if (retry_report_q[1]) begin
        err_q.valid <= 1'b1;
        err_q.cause <= ERR_RETRY_LIMIT;
        err_q.epoch <= target_i.epoch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restore ports
  // ---------------------------------------------------------------------------

  logic                 entry_write;
  logic                 restore_write;
  logic [NUM_CORES-1:0] port_halt;

  assign entry_write   = (state_q == SEQ_ENTRY_WRITE);
  assign restore_write = (state_q == SEQ_RB_RESTORE);

  kun_rollback_seq_port #(
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .mode_i          (mode_q),
      .skew_i          (skew_q),
      .halt_i          (halt_q),
      .drain_i         (drain_q),
      .inv_i           (inv_q),
      .pc_split_i      (pc_split_q),
      .pc_lock_i       (pc_lock_q),
      .pc_exit_i       (pc_exit_q),
      .pc_restore_i    (pc_restore_q),
      .entry_write_i   (entry_write),
      .entry_step_i    (step_q),
      .restore_write_i (restore_write),
      .rest_wr_i       (rest_wr_i),
      .shadow_pc_i     (shadow_pc_i),
      .target_pc_i     (target_i.start_pc),
      .core_halt_ack_i (core_halt_ack_i),
      .core_held_i     (core_held_i),
      .halt_wait_i     (halt_wait),
      .inv_wait_i      (inv_wait),
      .inv_seen_i      (inv_seen_q),
      .wait_restart_i  (wait_restart),
      .bus_idle_i      (bus_idle),
      .core_restore_o  (core_restore_o),
      .halt_acked_o    (halt_acked),
      .halt_line_full_o(halt_line_full),
      .ack_expired_o   (ack_expired)
  );

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      port_halt[core] = core_restore_o[core].halt_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // A pending switch between the lockstep modes, or an exit that waits for a
  // replay or a rollback, keeps the busy flag up until the mode changes.
  logic change_pending;

  assign change_pending = ((state_q == SEQ_RUN_LOCK) || rolling_back) && (cfg_i.mode_req != mode_q);

  assign mode_o = mode_q;
  assign skew_o = skew_q;
  assign mode_busy_o = change_pending ||
                       ((state_q != SEQ_RUN_SPLIT) && (state_q != SEQ_RUN_LOCK) &&
                        (state_q != SEQ_RESET_HALT) && (state_q != SEQ_ESCALATED) &&
                        !rolling_back);
  assign shadow_init_o = shadow_init_q;
  assign epoch_entry_o = epoch_entry_q;
  assign count_load_o = count_load_q;
  assign escalate_o = escalate_q;

  // A mismatch now would escalate for the retry limit
  assign retry_spent_o = can_roll_back && retry_spent && !escalate_q;
  assign err_o = err_q;

  // Responses to the cores stop once escalated. Verification runs one cycle
  // longer, because a compare result registered with the escalating error
  // reaches the checkpoint unit's commit a cycle after it. The squash comes
  // in the first frozen cycle, when no verify can still reach the store
  // buffer. A rollback freezes on the same timing and thaws in the cycle
  // the leading core resumes.
  logic freeze_q;
  logic squash_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q      <= 1'b0;
      squash_late_q <= 1'b0;
    end else begin
      freeze_q      <= escalate_q || rolling_back;
      squash_late_q <= squash_q;
    end
  end

  assign freeze_o = freeze_q && (escalate_q || rolling_back);
  assign squash_o = squash_late_q || rb_squash_q;
  assign flush_o = escalate_q || rb_squash_q;
  assign close_req_o = (state_q == SEQ_EXIT_CLOSE);

  // The policy keeps running through the draining halt of the exit. A drain
  // point the leading core presented before the halt needs its epoch closed
  // before it can complete, and the core acknowledges only after that.
  assign policy_stop_o = (state_q != SEQ_RUN_LOCK) && (state_q != SEQ_EXIT_HALT) &&
                         (state_q != SEQ_EXIT_CLOSE);

  assign restore_start_o = restore_start_q;
  assign quiesce_o = (state_q == SEQ_RB_QUIESCE);
  assign wake_all_o = (state_q == SEQ_RB_QUIESCE);
  assign resumed_o = resumed_q;
  assign rollback_o = rolling_back;

  // Leading-core reads not yet on AR are dropped from the detection cycle,
  // decoded here without a register, to the resume. Every error that
  // escalates from lockstep operation or an exit stops them in its detection
  // cycle too, so no device load or atomic is handed to the bus there and
  // the bus drops one whose read has not started. From the next cycle io is
  // stopped by the escalation itself, and the cores stay halted.
  logic checking;

  assign checking = lockstep && ((state_q == SEQ_RUN_LOCK) || (state_q == SEQ_EXIT_HALT) ||
                                 (state_q == SEQ_EXIT_CLOSE) || (state_q == SEQ_EXIT_DRAIN));
  assign read_stop_o = rolling_back ||
      (checking && (mismatch || fatal_any || fatal_lockstep || (|ack_expired)) && !escalate_q);
  assign rollback_start_o = rollback_start_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic port_load;
  logic port_write;

  assign port_load = pc_split_q || pc_lock_q || pc_exit_q || pc_restore_q;
  assign port_write = core_restore_o[LEAD].wr[0].valid || core_restore_o[LEAD].wr[1].valid || inv_q;

  `KUN_ASSERT(pc_load_only_when_halted, port_load |-> (&port_halt && &core_halt_ack_i), clk_i,
              rst_ni)
  `KUN_ASSERT(writes_only_when_halted, port_write |-> (&port_halt && &core_halt_ack_i), clk_i,
              rst_ni)
  `KUN_ASSERT(escalation_sticky, escalate_q |=> escalate_q, clk_i, rst_ni)
  `KUN_ASSERT(escalated_cores_halted, escalate_q |-> &halt_q, clk_i, rst_ni)
  `KUN_ASSERT(drain_steady_while_halted, (halt_q[LEAD] && $past(halt_q[LEAD])
                                         && !escalate_q && !rolling_back) |-> $stable(drain_q),
              clk_i, rst_ni)
  `KUN_ASSERT(squash_when_frozen, squash_o |-> freeze_o, clk_i, rst_ni)
  `KUN_ASSERT(policy_runs_while_draining, (state_q == SEQ_EXIT_HALT) |-> !policy_stop_o, clk_i,
              rst_ni)
  `KUN_ASSERT(skew_in_range, (skew_q >= SKEW_W'(1)) && (skew_q <= SKEW_W'(MAX_SKEW)), clk_i, rst_ni)

  // Rollback
  `KUN_ASSERT(rollback_halt_held, rolling_back |-> (halt_q[LEAD] && !drain_q), clk_i, rst_ni)
  `KUN_ASSERT(rollback_halt_within_two, detect_q |-> core_restore_o[LEAD].halt_req, clk_i, rst_ni)
  `KUN_ASSERT(resume_after_restore, (resumed_q && !escalate_q) |-> ($past
                                    (done_seen_q && inv_given_q && &inv_seen_q) && !halt_q[LEAD]),
              clk_i, rst_ni)
  `KUN_ASSERT(reads_stop_with_halt, (rolling_back && !escalate_q) |-> read_stop_o, clk_i, rst_ni)
  `KUN_ASSERT(reads_stop_at_escalation, (escalate_d && !escalate_q && checking) |-> read_stop_o,
              clk_i, rst_ni)
  `KUN_ASSERT(reads_stop_in_lockstep, read_stop_o |-> lockstep, clk_i, rst_ni)
  `KUN_ASSERT(one_rollback_in_flight, detect_q |-> !$past(rolling_back), clk_i, rst_ni)
  logic quiesced;

  assign quiesced = (state_q == SEQ_RB_QUIESCE) && &halt_acked && bus_rd_idle_i[LEAD] &&
                    io_idle_i && drained;

  `KUN_ASSERT(squash_after_quiesce, rb_squash_q |-> $past(quiesced), clk_i, rst_ni)
  `KUN_ASSERT(restore_while_frozen,
              (restore_start_q || (count_load_q && rolling_back)) |-> freeze_o, clk_i, rst_ni)
  `KUN_ASSERT(rollback_only_in_mode_2, rolling_back |-> (mode_q == MODE_ROLLBACK), clk_i, rst_ni)
  `KUN_ASSERT(rollback_counted_once_logged, rollback_start_q |-> (rolling_back && (detect_q || $past
                                            (target_check_q && target_i.logged))), clk_i, rst_ni)

  // Trailing halt and acknowledges
  localparam int unsigned AGE_W = $clog2(MAX_SKEW + 2);

  logic [AGE_W-1:0] lead_halt_age_q;
  logic             halt_wait_passed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_halt_age_q <= '0;
    end else if (!halt_q[LEAD]) begin
      lead_halt_age_q <= '0;
    end else if (lead_halt_age_q != AGE_W'(MAX_SKEW + 1)) begin
      lead_halt_age_q <= lead_halt_age_q + AGE_W'(1);
    end
  end

  assign halt_wait_passed = ((state_q == SEQ_SPLIT_ACK) && (state_d == SEQ_SPLIT_LOAD)) ||
      ((state_q == SEQ_ENTRY_HALT) && (state_d == SEQ_ENTRY_DRAIN)) ||
      ((state_q == SEQ_EXIT_HALT) && (state_d == SEQ_EXIT_CLOSE)) ||
      ((state_q == SEQ_RB_QUIESCE) && (state_d == SEQ_RB_LOAD));

  `KUN_ASSERT(ack_after_own_halt, halt_wait_passed |-> &(core_halt_ack_i & port_halt & $past
                                  (port_halt)), clk_i, rst_ni)
  `KUN_ASSERT(trail_ack_after_lead_halt,
              (halt_wait_passed && (mode_q != MODE_SPLIT)) |-> (lead_halt_age_q > AGE_W'(skew_q)),
              clk_i, rst_ni)
  `KUN_ASSERT(no_port_action_when_escalated, escalate_q |-> !(port_load || port_write), clk_i,
              rst_ni)
  `KUN_ASSERT(retry_report_after_escalation, retry_report_q[1] |-> (escalate_q && !timeout_d),
              clk_i, rst_ni)

  `KUN_COVER(rollback_joined, rolling_back && mismatch, clk_i, rst_ni)
  `KUN_COVER(retry_limit_reached, retry_err_d, clk_i, rst_ni)
  `KUN_COVER(escalation_in_rollback, rolling_back && escalate_d, clk_i, rst_ni)

endmodule
