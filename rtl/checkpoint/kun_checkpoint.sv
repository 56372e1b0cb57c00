// =============================================================================
// kun_checkpoint.sv
// Checkpoint slots, undo banks and restore walk
// =============================================================================

module kun_checkpoint
  import kun_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned SHADOW_CSRS = NUM_CSR,
    localparam int unsigned SHADOW_ENTRIES = NUM_INT + NUM_FP + SHADOW_CSRS
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  kun_cfg_t                                               cfg_i,
    input  kun_mode_e                                              mode_i,
    input  logic                                                   entry_i,
    input  kun_boundary_t                                          boundary_i,
    input  kun_rec_lanes_t                                         rec_i,
    input  kun_epoch_t         [  NUM_LANES-1:0]                   rec_epoch_i,
    input  logic                                                   lead_run_i,
    input  kun_undo_wr_lanes_t                                     undo_wr_i,
    input  kun_sig_result_t                                        sig_result_i,
    input  logic               [STORE_SEQ_W-1:0]                   store_seq_i,
    input  logic               [STORE_SEQ_W-1:0]                   taken_seq_i,
    input  logic                                                   freeze_i,
    input  logic                                                   wake_warn_i,
    input  logic                                                   wake_all_i,
    output logic                                                   slot_ready_o,
    output logic                                                   mode_switch_o,
    output logic               [       SLOT_W:0]                   used_o,
    output kun_verified_t                                          verified_o,
    output logic                                                   all_verified_o,
    output kun_target_t                                            target_o,
    output kun_epoch_t                                             open_epoch_o,
    input  logic                                                   restore_start_i,
    output logic                                                   restore_done_o,
    output logic               [  NUM_LANES-1:0][SHADOW_IDX_W-1:0] shadow_rd_idx_o,
    input  logic               [  NUM_LANES-1:0][  ECC_CODE_W-1:0] shadow_rd_code_i,
    output kun_rest_wr_lanes_t                                     rest_wr_o,
    output kun_pwr_e           [      SLOTS-1:0]                   bank_pwr_o,
    output kun_pwr_e           [      SLOTS-1:0]                   bank_supply_o,
    output kun_err_t                                               err_o,
    output logic                                                   ecc_corrected_o
);

  `include "kun_assert.svh"

  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam logic [SLOT_IDX_W-1:0] LAST_SLOT = SLOT_IDX_W'(SLOTS - 1);
  localparam logic [SHADOW_IDX_W-1:0] MCYCLE_ENTRY = SHADOW_IDX_W'(SHADOW_CSR_BASE + 2);

  typedef logic [SLOT_IDX_W-1:0] slot_t;

  // Epoch identifiers run through the slots in order and flip the wrap bit
  // each time the slot index returns to zero.
  function automatic kun_epoch_t next_epoch(input kun_epoch_t epoch);
    kun_epoch_t next;
    if (epoch.slot == SLOT_W'(LAST_SLOT)) begin
      next.wrap = ~epoch.wrap;
      next.slot = '0;
    end else begin
      next.wrap = epoch.wrap;
      next.slot = epoch.slot + 1'b1;
    end
    return next;
  endfunction

  // Below eight slots the top bit of the epoch's slot field is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(input logic [SLOT_W-1:0] slot);
    return slot_t'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  // The slots form the in-order checkpoint buffer of Checkpoint Allocation
  // and Release, section 3 (Checkpoint Buffer Organization): a boundary opens
  // the slot above the open one, and verified slots commit from the head.

  kun_slot_state_e [SLOTS-1:0]                  state_q;
  kun_slot_state_e [SLOTS-1:0]                  state_d;
  kun_epoch_t      [SLOTS-1:0]                  epoch_q;
  logic            [SLOTS-1:0][       XLEN-1:0] start_pc_q;
  logic            [SLOTS-1:0][  RET_CNT_W-1:0] start_count_q;
  logic            [SLOTS-1:0][STORE_SEQ_W-1:0] start_seq_q;
  logic            [SLOTS-1:0]                  logged_q;
  logic            [SLOTS-1:0]                  matched_q;
  logic            [SLOTS-1:0]                  matched_d;
  logic            [SLOTS-1:0]                  seq_closed_q;
  logic            [      1:0][      SLOTS-1:0] seq_borrow_q;
  logic            [      1:0][      SLOTS-1:0] seq_high_sign_q;
  logic            [      1:0][      SLOTS-1:0] seq_high_low_zero_q;
  logic            [SLOTS-1:0]                  stores_done;

  logic                                         running_q;
  slot_t                                        head_q;
  slot_t                                        head_d;
  slot_t                                        head_succ;
  slot_t                                        open_q;
  slot_t                                        open_d;
  logic            [ SLOT_W:0]                  used_q;
  logic            [ SLOT_W:0]                  used_d;

  slot_t                                        next_slot;
  slot_t                                        after_slot;
  logic                                         allocate;
  logic                                         commit;
  logic                                         restore_done;
  logic                                         restore_busy;
  logic            [SLOTS-1:0]                  open_vec;
  logic            [SLOTS-1:0]                  closed_vec;
  logic            [SLOTS-1:0]                  free_vec;
  logic            [SLOTS-1:0]                  next_vec;
  logic            [SLOTS-1:0]                  ahead_vec;

  // Before lockstep entry the next slot to open is slot 0
  assign next_slot  = !running_q ? '0 : (open_q == LAST_SLOT) ? '0 : open_q + 1'b1;
  assign after_slot = (next_slot == LAST_SLOT) ? '0 : next_slot + 1'b1;
  assign head_succ  = (head_q == LAST_SLOT) ? '0 : head_q + 1'b1;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      open_vec[slot]   = state_q[slot] == SLOT_OPEN;
      closed_vec[slot] = state_q[slot] == SLOT_CLOSED;
      free_vec[slot]   = state_q[slot] == SLOT_FREE;
    end
    next_vec = '0;
    next_vec[next_slot] = free_vec[next_slot];
    ahead_vec = free_vec;
  end

  // ---------------------------------------------------------------------------
  // Switch between the lockstep modes
  // ---------------------------------------------------------------------------

  // A switch to rollback mode waits for a boundary whose new slot's bank is
  // out of the off state. A switch back takes the next boundary. The slot a
  // boundary opens is logged when rollback mode holds from that boundary on.

  logic powered;
  logic to_rollback;
  logic to_detect;
  logic opened_logged;

  assign powered = mode_i == MODE_ROLLBACK;

  assign to_rollback = (mode_i == MODE_DETECT) && (cfg_i.mode_req == MODE_ROLLBACK) &&
      (bank_pwr_o[next_slot] != PWR_OFF);
  assign to_detect = (mode_i == MODE_ROLLBACK) && (cfg_i.mode_req == MODE_DETECT);
  assign opened_logged = (mode_i == MODE_ROLLBACK) ? !to_detect : to_rollback;
  assign mode_switch_o = allocate & (to_rollback | to_detect);

  // ---------------------------------------------------------------------------
  // Head slot start
  // ---------------------------------------------------------------------------

  // The head slot's start is copied from the table as the head moves, and the
  // target is driven from these registers. The rollback sequence passes the
  // target PC to the core ports in the same cycle, which leaves no time for a
  // slot select in front of it.

  kun_epoch_t                   head_epoch_q;
  logic       [  RET_CNT_W-1:0] head_count_q;
  logic       [       XLEN-1:0] head_pc_q;
  logic       [STORE_SEQ_W-1:0] head_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_epoch_q <= '0;
      head_count_q <= '0;
      head_pc_q    <= '0;
      head_seq_q   <= '0;
    end else if (entry_i) begin
      head_epoch_q <= '0;
      head_count_q <= '0;
      head_pc_q    <= cfg_i.lock_entry_pc;
      head_seq_q   <= '0;
    end else if (!restore_done) begin
      if (allocate && next_slot == head_d) begin
        head_epoch_q <= boundary_i.epoch;
        head_count_q <= boundary_i.count;
        head_pc_q    <= boundary_i.start_pc;
        head_seq_q   <= boundary_i.store_seq;
      end else if (commit) begin
        head_epoch_q <= epoch_q[head_succ];
        head_count_q <= start_count_q[head_succ];
        head_pc_q    <= start_pc_q[head_succ];
        head_seq_q   <= start_seq_q[head_succ];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verification
  // ---------------------------------------------------------------------------

  // Signature verdicts mark their slot. The store check compares against the
  // next slot's start sequence one cycle late, which is safe because neither
  // store count falls while a slot is closed.
  //
  // Every store of the epoch must also have been taken by the store buffer.
  // The verified broadcast marks only entries already allocated, and a store
  // can be compared while it still waits in the ingress queue behind a full
  // buffer.

  always_comb begin
    matched_d = matched_q;
    if (sig_result_i.valid && sig_result_i.match) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!free_vec[slot] && epoch_q[slot] == sig_result_i.epoch) begin
          matched_d[slot] = 1'b1;
        end
      end
    end
  end

  // Store counts against the next slot's start, split at bit 16 to keep the
  // subtracts short. Each half is subtracted and registered here, and the
  // sign of the whole distance is put together in the commit cycle: the low
  // half's borrow flips the high half's sign only when the high half's other
  // bits are all zero. Index 0 is the compared count, index 1 the taken count.
  localparam int unsigned SEQ_HALF = STORE_SEQ_W / 2;

  logic [1:0][STORE_SEQ_W-1:0] seq_count;

  assign seq_count = {taken_seq_i, store_seq_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_closed_q        <= '0;
      seq_borrow_q        <= '0;
      seq_high_sign_q     <= '0;
      seq_high_low_zero_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [STORE_SEQ_W-1:0] start;
        start = start_seq_q[(slot==SLOTS-1)?0 : slot+1];
        seq_closed_q[slot] <= closed_vec[slot];
        for (int count = 0; count < 2; count++) begin
          logic [  SEQ_HALF:0] low;
          logic [SEQ_HALF-1:0] high;
          low  = {1'b0, seq_count[count][SEQ_HALF-1:0]} - {1'b0, start[SEQ_HALF-1:0]};
          high = seq_count[count][STORE_SEQ_W-1:SEQ_HALF] - start[STORE_SEQ_W-1:SEQ_HALF];
          seq_borrow_q[count][slot]        <= low[SEQ_HALF];
          seq_high_sign_q[count][slot]     <= high[SEQ_HALF-1];
          seq_high_low_zero_q[count][slot] <= high[SEQ_HALF-2:0] == '0;
        end
      end
    end
  end

  assign stores_done = seq_closed_q &
      ~(seq_high_sign_q[0] ^ (seq_borrow_q[0] & seq_high_low_zero_q[0])) &
      ~(seq_high_sign_q[1] ^ (seq_borrow_q[1] & seq_high_low_zero_q[1]));

  assign commit = running_q & ~freeze_i & ~restore_busy & closed_vec[head_q] &
      matched_q[head_q] & stores_done[head_q];

  assign verified_o.valid = commit;
  assign verified_o.epoch = head_epoch_q;

  // ---------------------------------------------------------------------------
  // Allocation, commit and reopen
  // ---------------------------------------------------------------------------

  assign allocate = running_q & boundary_i.valid & ~entry_i;

  always_comb begin
    state_d = state_q;
    head_d  = head_q;
    open_d  = open_q;
    used_d  = used_q;

    if (entry_i) begin
      state_d    = '{default: SLOT_FREE};
      state_d[0] = SLOT_OPEN;
      head_d     = '0;
      open_d     = '0;
      used_d     = (SLOT_W + 1)'(1);
    end else if (restore_done) begin
      // Target reopens, every younger slot is freed
      state_d         = '{default: SLOT_FREE};
      state_d[head_q] = SLOT_OPEN;
      open_d          = head_q;
      used_d          = (SLOT_W + 1)'(1);
    end else begin
      if (allocate) begin
        state_d[open_q]    = SLOT_CLOSED;
        state_d[next_slot] = SLOT_OPEN;
        open_d             = next_slot;
      end
      if (commit) begin
        state_d[head_q] = SLOT_FREE;
        head_d          = head_succ;
      end
      used_d = used_q + (SLOT_W + 1)'(allocate) - (SLOT_W + 1)'(commit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      state_q       <= '{default: SLOT_FREE};
      head_q        <= '0;
      open_q        <= '0;
      used_q        <= '0;
      matched_q     <= '0;
      logged_q      <= '0;
      epoch_q       <= '0;
      start_pc_q    <= '0;
      start_count_q <= '0;
      start_seq_q   <= '0;
    end else begin
      running_q <= running_q | entry_i;
      state_q   <= state_d;
      head_q    <= head_d;
      open_q    <= open_d;
      used_q    <= used_d;
      matched_q <= matched_d;

      if (entry_i) begin
        matched_q        <= '0;
        logged_q[0]      <= mode_i == MODE_ROLLBACK;
        epoch_q[0]       <= '0;
        start_pc_q[0]    <= cfg_i.lock_entry_pc;
        start_count_q[0] <= '0;
        start_seq_q[0]   <= '0;
      end else if (restore_done) begin
        matched_q <= '0;
      end else if (allocate) begin
        matched_q[next_slot]     <= 1'b0;
        logged_q[next_slot]      <= opened_logged;
        epoch_q[next_slot]       <= boundary_i.epoch;
        start_pc_q[next_slot]    <= boundary_i.start_pc;
        start_count_q[next_slot] <= boundary_i.count;
        start_seq_q[next_slot]   <= boundary_i.store_seq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dirty and lane vectors
  // ---------------------------------------------------------------------------

  logic  [    SLOTS-1:0][SHADOW_ENTRIES-1:0] dirty_q;
  logic  [    SLOTS-1:0][SHADOW_ENTRIES-1:0] lane_q;
  logic  [    SLOTS-1:0]                     any_dirty_q;
  logic  [NUM_LANES-1:0]                     undo_live;
  logic  [NUM_LANES-1:0]                     undo_take;
  slot_t [NUM_LANES-1:0]                     undo_slot;

  // Writes for a slot opened in detection-only mode are dropped. Such a slot
  // is never restored, and its bank may be off, which would hold every later
  // write of the lane in the wake queue for the wake from off.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_undo
    assign undo_slot[lane] = slot_of(undo_wr_i[lane].epoch.slot);
    assign undo_live[lane] = undo_wr_i[lane].valid & ~entry_i &
        ~free_vec[undo_slot[lane]] & (epoch_q[undo_slot[lane]] == undo_wr_i[lane].epoch) &
        (undo_wr_i[lane].idx < SHADOW_IDX_W'(SHADOW_ENTRIES));
    assign undo_take[lane] = undo_live[lane] & logged_q[undo_slot[lane]] & powered;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q     <= '0;
      lane_q      <= '0;
      any_dirty_q <= '0;
    end else if (entry_i || restore_done) begin
      dirty_q     <= '0;
      any_dirty_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (undo_take[lane]) begin
          dirty_q[undo_slot[lane]][undo_wr_i[lane].idx] <= 1'b1;
          lane_q[undo_slot[lane]][undo_wr_i[lane].idx]  <= 1'(lane);
          any_dirty_q[undo_slot[lane]]                  <= 1'b1;
        end
      end
      if (commit) begin
        dirty_q[head_q]     <= '0;
        any_dirty_q[head_q] <= 1'b0;
      end
      if (allocate) begin
        dirty_q[next_slot]     <= '0;
        any_dirty_q[next_slot] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Undo banks
  // ---------------------------------------------------------------------------

  // Banks are powered in rollback mode. The bank of every free slot is held
  // in retention, so boundaries can follow in consecutive cycles while slots
  // are free, as a run of device stores needs. A bank takes longer to leave
  // the off state than a record takes to reach the policy, so no smaller set
  // of banks brackets every run. While a switch to rollback mode is requested
  // every free bank is raised.

  logic                                                     prewarm;
  logic                                                     wake_all_q;
  logic                                                     banks_idle;
  logic [    SLOTS-1:0][   NUM_LANES-1:0]                   rd_req;
  logic [    SLOTS-1:0][   NUM_LANES-1:0][SHADOW_IDX_W-1:0] rd_addr;
  logic [    SLOTS-1:0][   NUM_LANES-1:0][  ECC_CODE_W-1:0] rd_data;
  logic [NUM_LANES-1:0][  ECC_CODE_W-1:0]                   undo_code;
  logic [NUM_LANES-1:0][SHADOW_IDX_W-1:0]                   undo_idx;

  assign prewarm = (mode_i == MODE_DETECT) && (cfg_i.mode_req == MODE_ROLLBACK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_all_q <= 1'b0;
    end else if (entry_i || restore_done) begin
      wake_all_q <= 1'b0;
    end else if (wake_all_i || restore_start_i) begin
      wake_all_q <= 1'b1;
    end
  end

  // The slot a boundary opens asks for an active bank in the boundary cycle,
  // so a wake warning that ends with the boundary is not lost.
  logic [SLOTS-1:0] bank_open;

  always_comb begin
    bank_open = open_vec;
    if (allocate) begin
      bank_open[next_slot] = 1'b1;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_undo_fields
    assign undo_code[lane] = undo_wr_i[lane].code;
    assign undo_idx[lane]  = undo_wr_i[lane].idx;
  end

  kun_ckpt_banks #(
      .SLOTS(SLOTS)
  ) u_banks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (entry_i),
      .powered_i  (powered),
      .prewarm_i  (prewarm),
      .open_i     (bank_open),
      .closed_i   (closed_vec),
      .next_i     (next_vec),
      .ahead_i    (ahead_vec),
      .wake_warn_i(wake_warn_i),
      .wake_all_i (wake_all_q | wake_all_i),
      .wr_valid_i (undo_take),
      .wr_slot_i  (undo_slot),
      .wr_idx_i   (undo_idx),
      .wr_code_i  (undo_code),
      .rd_req_i   (rd_req),
      .rd_addr_i  (rd_addr),
      .rd_data_o  (rd_data),
      .pwr_o      (bank_pwr_o),
      .supply_o   (bank_supply_o),
      .idle_o     (banks_idle)
  );

  // ---------------------------------------------------------------------------
  // Counter mirrors
  // ---------------------------------------------------------------------------

  logic [XLEN-1:0] mirror_instret;
  logic [XLEN-1:0] mirror_mcycle;
  logic            mcycle_sent;
  logic [XLEN-1:0] mcycle_sent_value;

  // The mcycle mirror follows the value the walk writes to the cores
  always_comb begin
    mcycle_sent       = 1'b0;
    mcycle_sent_value = rest_wr_o[0].data;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (rest_wr_o[lane].valid && (rest_wr_o[lane].idx == MCYCLE_ENTRY)) begin
        mcycle_sent       = 1'b1;
        mcycle_sent_value = rest_wr_o[lane].data;
      end
    end
  end

  kun_ckpt_mirror #(
      .SLOTS(SLOTS)
  ) u_mirror (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .entry_i            (entry_i),
      .rec_i              (rec_i),
      .rec_epoch_i        (rec_epoch_i),
      .lead_run_i         (lead_run_i),
      .save_i             (allocate),
      .save_epoch_i       (boundary_i.epoch),
      .restore_i          (restore_start_i),
      .target_i           (head_q),
      .mcycle_sent_i      (mcycle_sent),
      .mcycle_sent_value_i(mcycle_sent_value),
      .instret_o          (mirror_instret),
      .mcycle_o           (mirror_mcycle)
  );

  // ---------------------------------------------------------------------------
  // Restore
  // ---------------------------------------------------------------------------

  logic [SLOTS-1:0] bank_awake;
  logic             restore_ready;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      bank_awake[slot] = bank_pwr_o[slot] != PWR_OFF;
    end
  end

  always_comb begin
    restore_ready = banks_idle;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (any_dirty_q[slot] && bank_pwr_o[slot] != PWR_ACTIVE) begin
        restore_ready = 1'b0;
      end
    end
  end

  kun_ckpt_restore #(
      .SLOTS(SLOTS),
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_restore (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (restore_start_i),
      .head_i          (head_q),
      .epoch_i         (head_epoch_q),
      .dirty_i         (dirty_q),
      .lane_i          (lane_q),
      .ready_i         (restore_ready),
      .rd_req_o        (rd_req),
      .rd_addr_o       (rd_addr),
      .rd_data_i       (rd_data),
      .shadow_rd_idx_o (shadow_rd_idx_o),
      .shadow_rd_code_i(shadow_rd_code_i),
      .instret_i       (mirror_instret),
      .mcycle_i        (mirror_mcycle),
      .rest_wr_o       (rest_wr_o),
      .busy_o          (restore_busy),
      .done_o          (restore_done),
      .err_o           (err_o),
      .corrected_o     (ecc_corrected_o)
  );

  assign restore_done_o = restore_done;

  // ---------------------------------------------------------------------------
  // Status outputs
  // ---------------------------------------------------------------------------

  // A boundary on boundary_i takes the next slot in this cycle, so the policy
  // is shown the slot after it, in the mode that holds from that boundary on.
  logic ready_next;
  logic ready_after;

  assign ready_next = (used_q < (SLOT_W + 1)'(SLOTS)) && (!powered || bank_awake[next_slot]);
  assign ready_after = (used_q < (SLOT_W + 1)'(SLOTS - 1)) &&
      (!opened_logged || bank_awake[after_slot]);
  assign slot_ready_o = running_q & ~restore_busy & (allocate ? ready_after : ready_next);
  assign used_o = used_q;
  assign all_verified_o = closed_vec == '0;

  assign target_o.valid = running_q;
  assign target_o.logged = running_q & (&(logged_q | free_vec));
  assign target_o.epoch = head_epoch_q;
  assign target_o.count = head_count_q;
  assign target_o.start_pc = head_pc_q;
  assign target_o.store_seq = head_seq_q;
  assign open_epoch_o = epoch_q[open_q];

  // ---------------------------------------------------------------------------
  // Rollback and power assertions
  // ---------------------------------------------------------------------------

  logic [SLOTS-1:0] bank_read;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      bank_read[slot] = rd_req[slot] != '0;
    end
  end

  `KUN_ASSERT(no_verify_while_frozen, freeze_i |-> !verified_o.valid, clk_i, rst_ni)

  `KUN_ASSERT(no_bank_off_in_rollback, (powered && $past(powered)) |-> ((~bank_awake & $past
                                       (bank_awake)) == '0), clk_i, rst_ni)

  `KUN_ASSERT(slot_opened_in_retention,
              (allocate && (powered || to_rollback)) |-> bank_awake[next_slot], clk_i, rst_ni)

  `KUN_ASSERT(restore_reads_awake_banks, (bank_read & ~bank_awake) == '0, clk_i, rst_ni)

  `KUN_ASSERT(switch_at_boundary, mode_switch_o |-> allocate, clk_i, rst_ni)

  `KUN_COVER(switch_to_rollback, mode_switch_o && (mode_i == MODE_DETECT), clk_i, rst_ni)

  `KUN_COVER(switch_to_detect, mode_switch_o && (mode_i == MODE_ROLLBACK), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(slots_power_of_two,
                   (SLOTS >= 2) && (SLOTS == (1 << SLOT_IDX_W)) && (SLOTS <= NUM_SLOTS))

  `KUN_ASSERT(boundary_needs_slot, (boundary_i.valid && running_q && !entry_i) |-> $past
                                   (slot_ready_o), clk_i, rst_ni)

  `KUN_ASSERT(boundary_epoch_in_sequence,
              (boundary_i.valid && running_q && !entry_i) |-> (boundary_i.epoch == next_epoch(
              epoch_q[open_q])), clk_i, rst_ni)

  `KUN_ASSERT(allocate_in_order, allocate |=> (open_q == $past(next_slot)), clk_i, rst_ni)

  `KUN_ASSERT(commit_from_head, commit |-> (state_q[head_q] == SLOT_CLOSED), clk_i, rst_ni)

  logic head_start_same;

  assign head_start_same = (head_epoch_q == epoch_q[head_q]) &&
      (head_count_q == start_count_q[head_q]) && (head_pc_q == start_pc_q[head_q]) &&
      (head_seq_q == start_seq_q[head_q]);

  `KUN_ASSERT(head_start_copied, head_start_same, clk_i, rst_ni)

  `KUN_ASSERT(no_commit_while_frozen, freeze_i |-> !commit, clk_i, rst_ni)

  // The split compares give the signs of the whole 32-bit distances
  logic [SLOTS-1:0] stores_done_whole;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [STORE_SEQ_W-1:0] compared;
      logic [STORE_SEQ_W-1:0] taken;
      compared = store_seq_i - start_seq_q[(slot==SLOTS-1)?0 : slot+1];
      taken = taken_seq_i - start_seq_q[(slot==SLOTS-1)?0 : slot+1];
      stores_done_whole[slot] = closed_vec[slot] & ~compared[STORE_SEQ_W-1] & ~taken[STORE_SEQ_W-1];
    end
  end

  `KUN_ASSERT(stores_done_whole_distance, stores_done == $past(stores_done_whole), clk_i, rst_ni)

  `KUN_ASSERT(undo_for_live_epoch,
              (undo_wr_i[0].valid == undo_live[0]) && (undo_wr_i[1].valid == undo_live[1]), clk_i,
              rst_ni)

  logic [NUM_LANES-1:0] undo_repeat;
  logic                 undo_same_entry;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_undo_repeat
    assign undo_repeat[lane] = undo_take[lane] & dirty_q[undo_slot[lane]][undo_wr_i[lane].idx];
  end

  assign undo_same_entry = undo_take[0] & undo_take[1] & (undo_slot[0] == undo_slot[1]) &
      (undo_wr_i[0].idx == undo_wr_i[1].idx);

  `KUN_ASSERT(one_first_write_per_epoch, (undo_repeat == '0) && !undo_same_entry, clk_i, rst_ni)

  `KUN_ASSERT(no_undo_during_restore, restore_busy |-> (undo_take == '0), clk_i, rst_ni)

  // Verified epochs follow one another
  kun_epoch_t last_verified_q;
  logic       last_verified_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_verified_q       <= '0;
      last_verified_valid_q <= 1'b0;
    end else if (entry_i) begin
      last_verified_valid_q <= 1'b0;
    end else if (commit) begin
      last_verified_q       <= verified_o.epoch;
      last_verified_valid_q <= 1'b1;
    end
  end

  `KUN_ASSERT(verified_in_order,
              (verified_o.valid && last_verified_valid_q) |-> (verified_o.epoch == next_epoch(
              last_verified_q)), clk_i, rst_ni)

  `KUN_COVER(buffer_full, used_q == (SLOT_W + 1)'(SLOTS), clk_i, rst_ni)

  `KUN_COVER(commit_with_boundary, commit && allocate, clk_i, rst_ni)

  // Target, restore and verification order. The checkpoint stack proof
  // (Verification Plan, section 6) holds the same properties.
  `KUN_ASSERT(
      target_after_last_verified,
      (running_q && last_verified_valid_q) |-> (!free_vec[head_q] && (target_o.epoch == next_epoch(
      last_verified_q))), clk_i, rst_ni)

  `KUN_ASSERT(restore_reopens_target,
              restore_done |=> ((state_q[head_q] == SLOT_OPEN) && ($countones(free_vec)
              == SLOTS - 1) && (open_q == head_q) && $stable(head_q)
              && (used_q == (SLOT_W + 1)'(1))), clk_i, rst_ni)

  // The forced post-rollback boundary is never deferred for want of a slot
  `KUN_ASSERT(slot_ready_after_restore, restore_done |=> slot_ready_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The first boundary after a restore closes the target slot and opens the
  // one above it
  logic  forced_owed_q;
  slot_t forced_head_q;
  slot_t forced_above;
  logic  forced_placed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forced_owed_q <= 1'b0;
      forced_head_q <= '0;
    end else begin
      forced_head_q <= head_q;
      if (entry_i || restore_start_i || boundary_i.valid) begin
        forced_owed_q <= 1'b0;
      end else if (restore_done) begin
        forced_owed_q <= 1'b1;
      end
    end
  end

  assign forced_above = forced_head_q + 1'b1;
  assign forced_placed = (state_q[forced_head_q] == SLOT_CLOSED) &&
      (state_q[forced_above] == SLOT_OPEN) && (open_q == forced_above) &&
      (head_q == forced_head_q);

  `KUN_ASSERT(forced_boundary_above_target, (forced_owed_q && boundary_i.valid) |=> forced_placed,
              clk_i, rst_ni)
`endif

  // The store buffer retags a late boundary's stores in the cycle after the
  // boundary, so the epoch that boundary closes must not verify before the
  // cycle after that.
  `KUN_ASSERT(verify_after_close, commit |-> seq_closed_q[head_q], clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Stack invariants
  // ---------------------------------------------------------------------------

  // Each invariant is one expression, so a formal harness can prove it at a
  // reduced slot count. The FORMAL block repeats them for a front end that
  // defines SYNTHESIS and takes only single-expression properties.

  logic inv_contiguous;
  logic inv_free_clean;
  logic inv_used_count;
  logic inv_open_on_top;
  logic inv_commit_order;

  always_comb begin
    logic [SLOT_W:0] in_use;
    inv_contiguous = 1'b1;
    inv_free_clean = 1'b1;
    in_use         = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_t age;
      age = slot_t'(slot) - head_q;
      if (!free_vec[slot] != ((SLOT_W + 1)'(age) < used_q)) begin
        inv_contiguous = 1'b0;
      end
      if (free_vec[slot] && dirty_q[slot] != '0) begin
        inv_free_clean = 1'b0;
      end
      in_use += (SLOT_W + 1)'(!free_vec[slot]);
    end
    inv_used_count = in_use == used_q;
    inv_open_on_top = !running_q ||
        (open_vec[open_q] && (slot_t'(head_q + slot_t'(used_q - 1'b1)) == open_q) &&
         ($countones(open_vec) == 1));
    inv_commit_order = !commit || (closed_vec[head_q] &&
        (!last_verified_valid_q || epoch_q[head_q] == next_epoch(last_verified_q)));
  end

  `KUN_ASSERT(stack_contiguous, inv_contiguous, clk_i, rst_ni)

  `KUN_ASSERT(free_slot_clean, inv_free_clean, clk_i, rst_ni)

  `KUN_ASSERT(used_count, inv_used_count, clk_i, rst_ni)

  `KUN_ASSERT(open_on_top, inv_open_on_top, clk_i, rst_ni)

  `KUN_ASSERT(commit_in_order, inv_commit_order, clk_i, rst_ni)

`ifdef FORMAL
  formal_stack_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_contiguous);
  formal_free_slot_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_free_clean);
  formal_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_used_count);
  formal_open_on_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_open_on_top);
  formal_commit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_commit_order);
`endif

endmodule
