// =============================================================================
// kun_policy.sv
// Boundary triggers and adaptive checkpoint distance
// =============================================================================

`include "kun_assert.svh"

module kun_policy
  import kun_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  kun_cfg_t                       cfg_i,
    input  kun_mode_e                      mode_i,
    input  logic                           stop_i,
    input  logic                           resumed_i,
    input  kun_target_t                    target_i,
    input  logic                           count_load_i,
    input  logic                           close_after_i,
    input  kun_rec_lanes_t                 rec_i,
    output kun_rec_lanes_t                 rec_o,
    output kun_epoch_t     [NUM_LANES-1:0] rec_epoch_o,
    output kun_boundary_t                  boundary_o,
    input  logic                           slot_ready_i,
    input  logic           [     SLOT_W:0] cb_used_i,
    input  logic           [   SB_IDX_W:0] sb_used_i,
    input  logic                           close_req_i,
    output logic                           close_ack_o,
    output logic                           wake_warn_o,
    input  logic                           store_take_i,
    output logic                           store_hold_o
);

  // Positions in a cycle: 0 ahead of lane 0, 1 after lane 0, 2 after lane 1
  localparam int unsigned NUM_POS = NUM_LANES + 1;
  localparam int unsigned POS_W = 2;
  localparam int unsigned THRESH_W = 6;
  localparam int unsigned HOLD_W = 3;

  // Cycles a close request is held before it is served, so that every record
  // older than the drain point has reached the policy input
  localparam logic [HOLD_W-1:0] CLOSE_HOLD = HOLD_W'(4);

  // Distance to the instruction and store thresholds that raises the warning
  localparam int unsigned WARN_INSNS = 16;
  localparam int unsigned WARN_STORES = 4;

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------

  kun_rec_lanes_t                                rec_q;
  logic           [NUM_POS-1:0][  RET_CNT_W-1:0] count_q;
  logic           [NUM_POS-1:0][STORE_SEQ_W-1:0] store_seq_q;
  logic           [   XLEN-1:0]                  start_pc_q;
  logic                                          at_end_q;
  logic                                          load_q;
  kun_epoch_t                                    load_epoch_q;
  logic                                          resumed_q;
  logic                                          close_after_q;

  kun_policy_count u_count (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .count_load_i(count_load_i),
      .target_i    (target_i),
      .rec_i       (rec_i),
      .rec_o       (rec_q),
      .count_o     (count_q),
      .store_seq_o (store_seq_q),
      .start_pc_o  (start_pc_q),
      .at_end_o    (at_end_q),
      .load_o      (load_q),
      .load_epoch_o(load_epoch_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resumed_q     <= 1'b0;
      close_after_q <= 1'b0;
    end else begin
      resumed_q     <= resumed_i;
      close_after_q <= close_after_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Distance and thresholds
  // ---------------------------------------------------------------------------

  logic [        CNT_W-1:0]               distance;
  logic [      NUM_POS-1:0][THRESH_W-1:0] store_left;
  logic [CYCLE_LIMIT_W-1:0]               age_load;
  logic                                   placed;

  kun_policy_distance u_distance (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .cb_used_i   (cb_used_i),
      .sb_used_i   (sb_used_i),
      .placed_i    (placed),
      .count_load_i(count_load_i),
      .reopen_i    (load_q),
      .resumed_i   (resumed_q),
      .distance_o  (distance),
      .store_left_o(store_left),
      .age_load_o  (age_load)
  );

  // ---------------------------------------------------------------------------
  // Open epoch state
  // ---------------------------------------------------------------------------

  // The instruction count is kept as the distance still to run (insn_left)
  // less the instructions of the boundary cycle (insn_owed). Loading the new
  // distance unchanged keeps the subtract out of the boundary decision.

  kun_epoch_t                     epoch_q;
  kun_epoch_t                     epoch_d;
  logic       [        CNT_W-1:0] insn_left_q;
  logic       [        CNT_W-1:0] insn_left_d;
  logic       [        POS_W-1:0] insn_owed_q;
  logic       [        POS_W-1:0] insn_owed_d;
  logic       [     THRESH_W-1:0] store_left_q;
  logic       [     THRESH_W-1:0] store_left_d;
  logic                           age_active_q;
  logic                           age_active_d;
  logic       [CYCLE_LIMIT_W-1:0] age_left_q;
  logic       [CYCLE_LIMIT_W-1:0] age_left_d;
  logic                           occupied_q;
  logic                           occupied_d;
  logic                           device_owed_q;
  logic                           device_owed_d;
  logic                           after_armed_q;
  logic                           after_armed_d;
  logic                           after_owed_q;
  logic                           after_owed_d;
  logic                           rollback_armed_q;
  logic                           rollback_armed_d;
  logic                           rollback_owed_q;
  logic                           rollback_owed_d;
  logic       [       HOLD_W-1:0] hold_q;
  logic       [       HOLD_W-1:0] hold_d;
  logic       [              1:0] init_q;

  // The first two cycles after reset reload the open epoch like a count
  // load, because the distance comes from registered configuration.
  logic                           init;
  logic                           restart;

  assign init    = init_q[1];
  assign restart = load_q || init;

  // ---------------------------------------------------------------------------
  // Lane flags
  // ---------------------------------------------------------------------------

  logic [NUM_LANES-1:0] valid;
  logic [NUM_LANES-1:0] retire;
  logic [NUM_LANES-1:0] store;
  logic [NUM_LANES-1:0] device;
  logic [NUM_LANES-1:0] irq;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      valid[lane]  = rec_q[lane].valid;
      retire[lane] = rec_q[lane].valid && rec_q[lane].last;
      store[lane]  = retire[lane] && rec_q[lane].store;
      device[lane] = store[lane] && rec_q[lane].device;
      irq[lane]    = valid[lane] && rec_q[lane].trap && rec_q[lane].cause.intr;
    end
  end

  // ---------------------------------------------------------------------------
  // Due triggers per position
  // ---------------------------------------------------------------------------

  // State from before a count load or reset does not carry into the reopened
  // epoch.
  logic                        occupied;
  logic                        device_owed;
  logic                        after_owed;
  logic                        rollback_owed;
  logic                        after_armed;
  logic                        rollback_armed;
  logic                        age_due;
  logic                        close_ready;

  logic [NUM_POS-1:0]          eligible;
  logic [NUM_POS-1:0]          nonempty;
  logic [NUM_POS-1:0]          last_pos;
  logic [NUM_POS-1:0]          arise_device;
  logic [NUM_POS-1:0]          arise_after;
  logic [NUM_POS-1:0]          arise_rollback;
  logic [NUM_POS-1:0]          due_insn;
  logic [NUM_POS-1:0]          due_store;
  logic [NUM_POS-1:0]          due_device;
  logic [NUM_POS-1:0]          due_irq;
  logic [NUM_POS-1:0]          due_after;
  logic [NUM_POS-1:0]          due_close;
  logic [NUM_POS-1:0]          due_rollback;
  logic [NUM_POS-1:0]          candidate;
  logic [NUM_POS-1:0][POS_W:0] insns_at;
  logic [NUM_POS-1:0][POS_W:0] stores_at;

  assign occupied = !restart && occupied_q;
  assign device_owed = !restart && device_owed_q;
  assign after_owed = !restart && after_owed_q;
  assign rollback_owed = !restart && rollback_owed_q;
  assign after_armed = (!restart && after_armed_q) || close_after_q;
  assign rollback_armed = (!restart && rollback_armed_q) || resumed_q;
  assign age_due = age_active_q && (age_left_q == '0);
  assign close_ready = close_req_i && (hold_q == CLOSE_HOLD);

  // Instructions and stores counted at each position, the owed ones included
  assign insns_at = {
    (POS_W + 1)'(insn_owed_q) + (POS_W + 1)'(retire[0]) + (POS_W + 1)'(retire[1]),
    (POS_W + 1)'(insn_owed_q) + (POS_W + 1)'(retire[0]),
    (POS_W + 1)'(insn_owed_q)
  };
  assign stores_at = {
    (POS_W + 1)'(store[0]) + (POS_W + 1)'(store[1]), (POS_W + 1)'(store[0]), (POS_W + 1)'(0)
  };

  assign eligible = {retire[1], retire[0], at_end_q};
  assign nonempty = {1'b1, 1'b1, occupied};
  assign last_pos = {valid[1], valid[0] && !valid[1], !valid[0]};

  always_comb begin
    for (int pos = 0; pos < NUM_POS; pos++) begin
      due_insn[pos]  = (insn_left_q[CNT_W-1:POS_W+1] == '0) &&
                       (insn_left_q[POS_W:0] <= insns_at[pos]);
      due_store[pos] = ((store_left_q[THRESH_W-1:POS_W+1] == '0) &&
                        (store_left_q[POS_W:0] <= stores_at[pos])) || age_due;
    end
  end

  // Each flag trigger is due from the position where it arises to the end of
  // the cycle. Device stores are bracketed, before the record and after it.
  assign arise_device[0] = device_owed || device[0];
  assign arise_device[1] = device[0] || device[1];
  assign arise_device[2] = device[1];

  assign arise_after[0] = after_owed;
  assign arise_after[1] = after_armed && retire[0];
  assign arise_after[2] = after_armed && !retire[0] && retire[1];

  assign arise_rollback[0] = rollback_owed;
  assign arise_rollback[1] = rollback_armed && retire[0];
  assign arise_rollback[2] = rollback_armed && !retire[0] && retire[1];

  assign due_device = {|arise_device, |arise_device[1:0], arise_device[0]};
  assign due_after = {|arise_after, |arise_after[1:0], arise_after[0]};
  assign due_rollback = {|arise_rollback, |arise_rollback[1:0], arise_rollback[0]};

  // An interrupt boundary is taken only ahead of its trap record
  assign due_irq = {1'b0, irq[1], irq[0]};

  // Close now, at the last position of the cycle
  assign due_close = due_after | (close_ready ? last_pos : '0);

  assign candidate = eligible & nonempty &
                     (due_insn | due_store | due_device | due_irq | due_close | due_rollback);

  // ---------------------------------------------------------------------------
  // Boundary choice
  // ---------------------------------------------------------------------------

  logic                       allowed;
  logic         [NUM_POS-1:0] place;
  logic         [NUM_POS-1:0] later;
  logic         [NUM_POS-1:0] reopen;
  kun_trigger_e               trigger;
  kun_epoch_t                 next_epoch;
  kun_epoch_t                 open_epoch;

  // slot_ready_i already counts the boundary on the output, so a boundary
  // can follow another in the next cycle in both lockstep modes.
  assign allowed = !stop_i && slot_ready_i && (mode_i != MODE_SPLIT) && !restart;

  // The earliest position wins. Later dues in the same cycle are owed to the
  // next cycle, so at most one boundary is placed per cycle.
  assign place[0] = allowed && candidate[0];
  assign place[1] = allowed && candidate[1] && !candidate[0];
  assign place[2] = allowed && candidate[2] && !candidate[1] && !candidate[0];
  assign placed = |place;

  assign later = place[0] ? 3'b110 : place[1] ? 3'b100 : place[2] ? 3'b000 : 3'b111;

  // A count load or reset reopens the epoch ahead of lane 0
  assign reopen = place | {2'b00, restart};

  always_comb begin
    if (|(place & due_rollback)) begin
      trigger = TRIG_ROLLBACK;
    end else if (|(place & due_close)) begin
      trigger = TRIG_CLOSE;
    end else if (|(place & due_device)) begin
      trigger = TRIG_DEVICE;
    end else if (|(place & due_irq)) begin
      trigger = TRIG_IRQ;
    end else if (|(place & due_store)) begin
      trigger = TRIG_STORE;
    end else begin
      trigger = TRIG_INSN;
    end
  end

  assign open_epoch = load_q ? load_epoch_q : epoch_q;
  assign next_epoch = epoch_q + 1'b1;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  logic [   POS_W-1:0] insns_after;
  logic [   POS_W-1:0] stores_after;
  logic                records_after;
  logic [     POS_W:0] insn_step;
  logic [   CNT_W-1:0] insn_remain;
  logic [THRESH_W-1:0] store_remain;
  logic                close_served;
  logic                close_empty;

  always_comb begin
    unique case (1'b1)
      reopen[0]: begin
        insns_after   = POS_W'(retire[0]) + POS_W'(retire[1]);
        stores_after  = POS_W'(store[0]) + POS_W'(store[1]);
        records_after = valid[0];
      end
      reopen[1]: begin
        insns_after   = POS_W'(retire[1]);
        stores_after  = POS_W'(store[1]);
        records_after = valid[1];
      end
      default: begin
        insns_after   = '0;
        stores_after  = '0;
        records_after = 1'b0;
      end
    endcase
  end

  // Both subtracts run beside the decision and are only selected by it
  assign insn_step = (POS_W + 1)'(insn_owed_q) + (POS_W + 1)'(retire[0]) + (POS_W + 1)'(retire[1]);
  assign insn_remain = (insn_left_q > CNT_W'(insn_step)) ? insn_left_q - CNT_W'(insn_step) : '0;
  assign store_remain = (store_left_q > THRESH_W'(stores_at[2])) ?
      store_left_q - THRESH_W'(stores_at[2]) : '0;

  always_comb begin
    epoch_d      = placed ? next_epoch : open_epoch;
    insn_left_d  = insn_remain;
    insn_owed_d  = '0;
    store_left_d = store_remain;
    occupied_d   = occupied || valid[0];
    age_active_d = (!restart && age_active_q) || store[0] || store[1];
    age_left_d   = age_left_q;
    if (!restart && age_active_q) begin
      if (age_left_q != '0) begin
        age_left_d = age_left_q - 1'b1;
      end
    end else begin
      age_left_d = age_load;
    end

    if (|reopen) begin
      insn_left_d  = distance;
      insn_owed_d  = insns_after;
      store_left_d = store_left[stores_after];
      occupied_d   = records_after;
      age_active_d = stores_after != '0;
      age_left_d   = age_load;
    end

    // Dues that fall after the chosen position stay owed
    device_owed_d    = |(arise_device & later & nonempty);
    after_owed_d     = |(arise_after & later & nonempty);
    rollback_owed_d  = |(arise_rollback & later & nonempty);
    after_armed_d    = after_armed && !retire[0] && !retire[1];
    rollback_armed_d = rollback_armed && !retire[0] && !retire[1];
  end

  // A close request is served at the last position of the cycle, or at once
  // when the open epoch is empty there.
  assign close_served = close_ready && |(place & last_pos);
  assign close_empty = close_ready && !valid[0] && !occupied;
  assign hold_d = (close_req_i && !close_served && !close_empty) ?
      ((hold_q == CLOSE_HOLD) ? hold_q : hold_q + 1'b1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q          <= '0;
      insn_left_q      <= '1;
      insn_owed_q      <= '0;
      store_left_q     <= '1;
      age_active_q     <= 1'b0;
      age_left_q       <= '0;
      occupied_q       <= 1'b0;
      device_owed_q    <= 1'b0;
      after_armed_q    <= 1'b0;
      after_owed_q     <= 1'b0;
      rollback_armed_q <= 1'b0;
      rollback_owed_q  <= 1'b0;
      hold_q           <= '0;
      init_q           <= 2'b11;
    end else begin
      epoch_q          <= epoch_d;
      insn_left_q      <= insn_left_d;
      insn_owed_q      <= insn_owed_d;
      store_left_q     <= store_left_d;
      age_active_q     <= age_active_d;
      age_left_q       <= age_left_d;
      occupied_q       <= occupied_d;
      device_owed_q    <= device_owed_d;
      after_armed_q    <= after_armed_d;
      after_owed_q     <= after_owed_d;
      rollback_armed_q <= rollback_armed_d;
      rollback_owed_q  <= rollback_owed_d;
      hold_q           <= hold_d;
      init_q           <= {init_q[0], 1'b0};
    end
  end

  // ---------------------------------------------------------------------------
  // Store hold
  // ---------------------------------------------------------------------------

  // Stores are counted again as the store buffer takes them, in the frame of
  // store_seq. Once the open epoch has taken its threshold of stores, the
  // next one is held at the data port until a boundary opens a new epoch.
  // Every term of the hold comes from flops, and the hold is itself a flop,
  // so the store handshake only picks between two compares.

  logic [STORE_SEQ_W-1:0] taken_q;
  logic [STORE_SEQ_W-1:0] taken_d;
  logic [STORE_SEQ_W-1:0] taken_next_q;
  logic [STORE_SEQ_W-1:0] taken_next_d;
  logic [STORE_SEQ_W-1:0] open_seq_q;
  logic [STORE_SEQ_W-1:0] open_seq_d;
  logic [   THRESH_W-1:0] open_thresh_q;
  logic [   THRESH_W-1:0] open_thresh_d;
  logic                   store_hold_q;
  logic                   store_hold_d;

  logic [   THRESH_W-1:0] cfg_thresh;
  logic [   THRESH_W-1:0] hold_thresh;
  logic [STORE_SEQ_W-1:0] store_limit;
  logic [STORE_SEQ_W-1:0] over_now;
  logic [STORE_SEQ_W-1:0] over_next;

  // The epoch a boundary or restart opens starts at that position's store
  // count, with the threshold of the same decision.
  always_comb begin
    open_seq_d    = open_seq_q;
    open_thresh_d = open_thresh_q;
    for (int pos = NUM_POS - 1; pos >= 0; pos--) begin
      if (reopen[pos]) begin
        open_seq_d    = store_seq_q[pos];
        open_thresh_d = store_left[0];
      end
    end
  end

  // The configured threshold reaches the hold a cycle before the epoch copy
  // does. Taking the lower of the two keeps a lowered threshold exact for the
  // epoch that the next decision opens.
  assign cfg_thresh  = (cfg_i.store_thresh == '0) ? THRESH_W'(1) : cfg_i.store_thresh;
  assign hold_thresh = (cfg_thresh < open_thresh_q) ? cfg_thresh : open_thresh_q;
  assign store_limit = open_seq_q + STORE_SEQ_W'(hold_thresh);
  assign over_now    = taken_q - store_limit;
  assign over_next   = taken_next_q - store_limit;

  always_comb begin
    taken_d      = store_take_i ? taken_next_q : taken_q;
    taken_next_d = store_take_i ? taken_next_q + 1'b1 : taken_next_q;
    if (count_load_i) begin
      taken_d      = target_i.store_seq;
      taken_next_d = target_i.store_seq + 1'b1;
    end
  end

  // A stop lifts the hold, because a draining halt waits for every retired
  // store to be presented and no boundary can be placed until it ends.
  assign store_hold_d = !stop_i && !restart && !count_load_i &&
      (store_take_i ? !over_next[STORE_SEQ_W-1] : !over_now[STORE_SEQ_W-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      taken_next_q  <= STORE_SEQ_W'(1);
      open_seq_q    <= '0;
      open_thresh_q <= THRESH_W'(1);
      store_hold_q  <= 1'b0;
    end else begin
      taken_q       <= taken_d;
      taken_next_q  <= taken_next_d;
      open_seq_q    <= open_seq_d;
      open_thresh_q <= open_thresh_d;
      store_hold_q  <= store_hold_d;
    end
  end

  assign store_hold_o = store_hold_q;

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------

  kun_rec_lanes_t                 rec_out_q;
  kun_epoch_t     [NUM_LANES-1:0] rec_epoch_q;
  kun_epoch_t     [NUM_LANES-1:0] rec_epoch_d;
  kun_boundary_t                  boundary_q;
  kun_boundary_t                  boundary_d;
  logic                           close_ack_q;
  logic                           wake_warn_q;
  logic                           warn_d;

  always_comb begin
    boundary_d         = '0;
    boundary_d.valid   = placed;
    boundary_d.trigger = trigger;
    boundary_d.epoch   = next_epoch;
    for (int pos = 0; pos < NUM_POS; pos++) begin
      if (place[pos]) begin
        boundary_d.count     = count_q[pos];
        boundary_d.store_seq = store_seq_q[pos];
      end
    end
    if (place[1]) begin
      boundary_d.start_pc = rec_q[0].next_pc;
    end else if (place[2]) begin
      boundary_d.start_pc = rec_q[1].next_pc;
    end else begin
      boundary_d.start_pc = start_pc_q;
    end
  end

  assign rec_epoch_d[0] = place[0] ? next_epoch : open_epoch;
  assign rec_epoch_d[1] = (place[0] || place[1]) ? next_epoch : open_epoch;

  // The warning is taken from the state ahead of the decision and holds
  // through the cycle that shows the boundary.
  assign warn_d = !init &&
      (((insn_left_q[CNT_W-1:5] == '0) &&
        (insn_left_q[4:0] <= 5'(WARN_INSNS) + 5'(insn_owed_q))) ||
       (store_left_q <= THRESH_W'(WARN_STORES)) || close_req_i || device_owed_q ||
       after_owed_q || rollback_owed_q || (age_active_q && (age_left_q == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_out_q   <= '0;
      rec_epoch_q <= '0;
      boundary_q  <= '0;
      close_ack_q <= 1'b0;
      wake_warn_q <= 1'b0;
    end else begin
      rec_out_q   <= rec_q;
      rec_epoch_q <= rec_epoch_d;
      boundary_q  <= boundary_d;
      close_ack_q <= close_served || close_empty;
      wake_warn_q <= warn_d;
    end
  end

  assign rec_o       = rec_out_q;
  assign rec_epoch_o = rec_epoch_q;
  assign boundary_o  = boundary_q;
  assign close_ack_o = close_ack_q;
  assign wake_warn_o = wake_warn_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Checker state: the last boundary since the most recent count load, and
  // the open epoch as seen at the outputs
  logic                       restart_seen_q;
  logic                       bound_seen_q;
  logic       [RET_CNT_W-1:0] bound_count_q;
  logic                       epoch_seen_q;
  kun_epoch_t                 bound_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seen_q <= 1'b0;
      bound_seen_q   <= 1'b0;
      bound_count_q  <= '0;
      epoch_seen_q   <= 1'b0;
      bound_epoch_q  <= '0;
    end else begin
      restart_seen_q <= restart;
      if (restart_seen_q) begin
        bound_seen_q  <= 1'b0;
        epoch_seen_q  <= 1'b1;
        bound_epoch_q <= epoch_q;
      end else if (boundary_o.valid) begin
        bound_seen_q  <= 1'b1;
        bound_count_q <= boundary_o.count;
        epoch_seen_q  <= 1'b1;
        bound_epoch_q <= boundary_o.epoch;
      end
    end
  end

  `KUN_ASSERT(one_boundary_per_cycle, $onehot0(place), clk_i, rst_ni)
  `KUN_ASSERT(boundary_needs_slot, boundary_o.valid |-> $past(slot_ready_i && !stop_i), clk_i,
              rst_ni)
  `KUN_ASSERT(boundary_count_rises,
              (boundary_o.valid && bound_seen_q) |-> (boundary_o.count > bound_count_q), clk_i,
              rst_ni)
  `KUN_ASSERT(
      boundary_epoch_steps,
      (boundary_o.valid && epoch_seen_q) |-> (boundary_o.epoch == kun_epoch_t'(bound_epoch_q + 1'b1)),
      clk_i, rst_ni)
  `KUN_ASSERT(boundary_after_instruction, placed |-> |(place & eligible & nonempty), clk_i, rst_ni)
  `KUN_ASSERT(close_ack_needs_request, close_ack_o |-> $past(close_req_i), clk_i, rst_ni)
  `KUN_ASSERT(no_boundary_on_restart, restart |-> !placed, clk_i, rst_ni)

  // Stores taken into the open epoch stay within its threshold, except just
  // after a stop or restart has lifted the hold
  logic [STORE_SEQ_W-1:0] epoch_taken;

  assign epoch_taken = taken_q - open_seq_q;

  `KUN_ASSERT(held_store_not_taken, store_hold_o |-> !store_take_i, clk_i, rst_ni)
  `KUN_ASSERT(epoch_stores_within_threshold,
              (store_take_i && !epoch_taken[STORE_SEQ_W-1] && !$past(
              stop_i || restart || count_load_i)) |-> (epoch_taken < STORE_SEQ_W'(open_thresh_q)),
              clk_i, rst_ni)

  // An epoch passes its threshold by retirement only while its boundary is refused
  `KUN_ASSERT(threshold_boundary_when_allowed,
              (!restart && allowed && (store_left_q == '0) && |(eligible & nonempty)) |-> placed,
              clk_i, rst_ni)
  `KUN_COVER(store_held, store_hold_o, clk_i, rst_ni)
`endif

endmodule
