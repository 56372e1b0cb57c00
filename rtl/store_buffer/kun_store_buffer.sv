// =============================================================================
// kun_store_buffer.sv
// Gated store buffer with forwarding and drain
// =============================================================================

`include "kun_assert.svh"

module kun_store_buffer
  import kun_pkg::*;
#(
    parameter int unsigned DEPTH = SB_DEPTH,
    parameter int unsigned AXI_OUTSTANDING = AXI_MAX_OUTSTAND
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Thresholds in the configuration belong to the policy.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kun_cfg_t                        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kun_mode_e                       mode_i,
    input  logic                            st_valid_i,
    output logic                            st_ready_o,
    // A store needs its address, size and data only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kun_dreq_t                       st_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            st_device_i,
    input  logic                            ld_valid_i,
    output logic                            ld_ready_o,
    input  kun_dreq_t                       ld_req_i,
    output kun_drsp_t                       ld_rsp_o,
    output logic                            bus_ld_valid_o,
    input  logic                            bus_ld_ready_i,
    output kun_ld_req_t                     bus_ld_req_o,
    input  kun_ld_rsp_t                     bus_ld_rsp_i,
    output logic                            wr_burst_valid_o,
    input  logic                            wr_burst_ready_i,
    output kun_wr_burst_t                   wr_burst_o,
    output logic                            wr_beat_valid_o,
    input  logic                            wr_beat_ready_i,
    output kun_wr_beat_t                    wr_beat_o,
    input  kun_wr_done_t                    wr_done_i,
    input  kun_boundary_t                   boundary_i,
    input  kun_verified_t                   verified_i,
    input  logic                            squash_i,
    input  logic                            flush_i,
    input  logic                            read_stop_i,
    input  logic                            count_load_i,
    input  kun_target_t                     target_i,
    input  kun_sb_wait_t                    wait_i,
    output logic                            wait_clear_o,
    output logic          [     SB_IDX_W:0] used_o,
    output logic          [STORE_SEQ_W-1:0] taken_seq_o,
    output logic                            empty_o,
    output kun_err_t                        err_o,
    output logic                            ecc_corrected_o,
    output logic                            verified_wait_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned COPIES = 3;
  localparam int unsigned FREE_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned NUM_ERR = 5;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [IDX_W-1:0] idx_t;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // Code words and strobe copies are public to the testbench, which injects
  // upsets into them.

  logic [DEPTH-1:0][SB_ADDR_CODE_W-1:0] addr_code_q  /* verilator public_flat_rw */;
  logic [DEPTH-1:0][LANES-1:0][SB_LANE_CODE_W-1:0] lane_code_q  /* verilator public_flat_rw */;
  logic [DEPTH-1:0][COPIES-1:0][LANES-1:0] strb_q  /* verilator public_flat_rw */;
  logic [DEPTH-1:0][2:0] offset_q;
  kun_size_e [DEPTH-1:0] size_q;
  logic [DEPTH-1:0] device_q;
  kun_epoch_t [DEPTH-1:0] epoch_q;
  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] valid_d;
  logic [DEPTH-1:0] verified_q;
  logic [DEPTH-1:0] verified_d;
  logic [DEPTH-1:0] issued_q;
  logic [DEPTH-1:0] issued_d;

  // ---------------------------------------------------------------------------
  // Pointers and ready
  // ---------------------------------------------------------------------------

  // A lookup compares every entry that was valid in the cycle the load was
  // taken, one cycle later, and reads lanes and epochs up to three cycles
  // later. Allocation therefore counts free entries from the head of the
  // cycle of the oldest load taken in the last two cycles. Without such a
  // load a freed entry is reused at once.

  logic alive_q;
  ptr_t head_q;
  ptr_t head_d;
  ptr_t head_prev_q;
  ptr_t head_prev2_q;
  ptr_t head_reuse;
  logic lookup_taken;
  logic [1:0] lookup_age_q;
  ptr_t tail_q;
  ptr_t tail_d;
  idx_t head_idx;
  idx_t tail_idx;
  logic full;
  logic store_fire;
  logic alloc;
  logic squash_fix_q;
  logic reload_wait_q;
  logic take_block;
  ptr_t squash_tail;
  logic [DEPTH-1:0] edge_vec;
  idx_t edge_idx;
  logic drain_read;
  logic drain_read_two;
  ptr_t drain_ptr;
  idx_t drain_idx;
  idx_t drain_next_idx;
  logic free;
  logic [FREE_W-1:0] free_count;
  kun_epoch_t store_epoch;
  logic running;

  assign head_idx   = head_q[IDX_W-1:0];
  assign tail_idx   = tail_q[IDX_W-1:0];
  assign drain_idx  = drain_ptr[IDX_W-1:0];
  assign running    = alive_q && (mode_i != MODE_SPLIT);
  assign full       = (tail_q - head_reuse) == ptr_t'(DEPTH);
  assign st_ready_o = running && !full && !take_block;
  assign store_fire = st_valid_i && st_ready_o;
  assign alloc      = store_fire && !squash_i;

  // From the cycle after a squash until the count load no store is taken,
  // so a re-executed store never takes a number of the squashed run. A store
  // taken in the squash cycle itself is unverified and dropped with the rest.
  // An escalation gives no count load, and the buffer then takes no store
  // until reset.
  assign take_block = squash_fix_q || reload_wait_q;

  // After a squash the kept entries run from the head to the first free
  // entry, so the new tail is where the valid run ends. Its wrap bit flips
  // when that index lies below the head.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      edge_vec[i] = valid_q[(i+DEPTH-1)%DEPTH] && !valid_q[i];
    end
    edge_idx = '0;
    for (int i = 0; i < DEPTH; i++) begin
      edge_idx |= edge_vec[i] ? idx_t'(i) : '0;
    end
    if (|edge_vec) begin
      squash_tail = {head_q[IDX_W] ^ (edge_idx < head_idx), edge_idx};
    end else if (|valid_q) begin
      squash_tail = tail_q;
    end else begin
      squash_tail = head_q;
    end
  end

  always_comb begin
    if (lookup_age_q[1]) begin
      head_reuse = head_prev2_q;
    end else if (lookup_age_q[0]) begin
      head_reuse = head_prev_q;
    end else begin
      head_reuse = head_q;
    end
  end

  always_comb begin
    head_d = head_q + (free ? ptr_t'(free_count) : '0);
    tail_d = squash_fix_q ? squash_tail : tail_q + ptr_t'(alloc);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      head_q        <= '0;
      head_prev_q   <= '0;
      head_prev2_q  <= '0;
      lookup_age_q  <= '0;
      tail_q        <= '0;
      squash_fix_q  <= 1'b0;
      reload_wait_q <= 1'b0;
    end else begin
      alive_q       <= 1'b1;
      head_q        <= head_d;
      head_prev_q   <= head_q;
      head_prev2_q  <= head_prev_q;
      lookup_age_q  <= {lookup_age_q[0], lookup_taken};
      tail_q        <= tail_d;
      squash_fix_q  <= squash_i;
      reload_wait_q <= (reload_wait_q || squash_i) && !count_load_i;
    end
  end

  assign used_o  = (SB_IDX_W + 1)'(tail_q - head_q);
  assign empty_o = tail_q == head_q;

  // ---------------------------------------------------------------------------
  // Store epoch
  // ---------------------------------------------------------------------------

  logic                   retag;
  logic                   retag_all;
  idx_t                   retag_count;
  kun_epoch_t             retag_epoch;
  idx_t                   retag_tail_q;
  logic       [DEPTH-1:0] retag_hit;

  kun_sb_epoch #(
      .DEPTH(DEPTH)
  ) u_epoch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (boundary_i),
      .count_load_i (count_load_i),
      .target_i     (target_i),
      .store_i      (store_fire),
      .count_o      (taken_seq_o),
      .epoch_o      (store_epoch),
      .retag_o      (retag),
      .retag_all_o  (retag_all),
      .retag_count_o(retag_count),
      .retag_epoch_o(retag_epoch)
  );

  // Entries taken before a late boundary are counted back from the tail of
  // the boundary's cycle. Verified entries are never retagged, which keeps a
  // retag that meets a squash off the kept run.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retag_tail_q <= '0;
    end else begin
      retag_tail_q <= tail_idx;
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      retag_hit[i] = retag && valid_q[i] && !verified_q[i] &&
          (retag_all || (idx_t'(retag_tail_q - idx_t'(i) - idx_t'(1)) < retag_count));
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  logic [SB_ADDR_CODE_W-1:0]                     st_addr_code;
  logic [          XLEN-1:0]                     st_lane_data;
  logic [         LANES-1:0][SB_LANE_CODE_W-1:0] st_lane_code;
  logic [         LANES-1:0]                     st_strb;

  kun_sb_addr_enc u_addr_enc (
      .addr_i(st_req_i.addr[PADDR_W-1:3]),
      .code_o(st_addr_code)
  );

  // Store data arrives right-justified and is placed in its byte lanes.
  assign st_lane_data = st_req_i.data << {st_req_i.addr[2:0], 3'b000};
  assign st_strb      = size_strb(st_req_i.addr[2:0], st_req_i.size);

  for (genvar b = 0; b < LANES; b++) begin : g_lane_enc
    kun_sb_lane_enc u_lane_enc (
        .data_i(st_lane_data[8*b+:8]),
        .code_o(st_lane_code[b])
    );
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      addr_code_q[tail_idx] <= st_addr_code;
      lane_code_q[tail_idx] <= st_lane_code;
      strb_q[tail_idx]      <= {COPIES{st_strb}};
      offset_q[tail_idx]    <= st_req_i.addr[2:0];
      size_q[tail_idx]      <= st_req_i.size;
      device_q[tail_idx]    <= st_device_i;
      epoch_q[tail_idx]     <= store_epoch;
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (retag_hit[i]) begin
        epoch_q[i] <= retag_epoch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  // Verification is in epoch order, so the verified entries are always a run
  // from the head and a squash keeps exactly that run.

  always_comb begin
    valid_d    = valid_q;
    verified_d = verified_q;
    issued_d   = issued_q;

    for (int i = 0; i < DEPTH; i++) begin
      if (verified_i.valid && valid_q[i] && (epoch_q[i] == verified_i.epoch)) begin
        verified_d[i] = 1'b1;
      end
    end

    if (drain_read) begin
      issued_d[drain_idx] = 1'b1;
    end
    if (drain_read_two) begin
      issued_d[drain_next_idx] = 1'b1;
    end

    if (free) begin
      for (int i = 0; i < DEPTH; i++) begin
        if ((FREE_W + IDX_W)'(idx_t'(idx_t'(i) - head_idx)) < (FREE_W + IDX_W)'(free_count)) begin
          valid_d[i] = 1'b0;
        end
      end
    end

    if (squash_i) begin
      valid_d = valid_d & verified_d;
    end

    if (alloc) begin
      valid_d[tail_idx]    = 1'b1;
      verified_d[tail_idx] = 1'b0;
      issued_d[tail_idx]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      verified_q <= '0;
      issued_q   <= '0;
    end else begin
      valid_q    <= valid_d;
      verified_q <= verified_d;
      issued_q   <= issued_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------

  // Second entry of a two-entry drain read
  assign drain_next_idx = drain_idx + 1'b1;

  kun_err_t drain_ecc_err;
  kun_err_t drain_lane_err;
  kun_err_t bus_err;
  logic     drain_corrected;

  kun_sb_drain #(
      .DEPTH(DEPTH),
      .AXI_OUTSTANDING(AXI_OUTSTANDING)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_valid_i   (valid_q),
      .entry_verified_i(verified_q),
      .entry_addr_i    (addr_code_q),
      .entry_offset_i  (offset_q),
      .entry_size_i    (size_q),
      .entry_strb_i    (strb_q),
      .entry_lane_i    (lane_code_q),
      .entry_device_i  (device_q),
      .entry_epoch_i   (epoch_q),
      .tail_i          (tail_q),
      .read_o          (drain_read),
      .read_two_o      (drain_read_two),
      .read_ptr_o      (drain_ptr),
      .free_o          (free),
      .free_count_o    (free_count),
      .wr_burst_valid_o(wr_burst_valid_o),
      .wr_burst_ready_i(wr_burst_ready_i),
      .wr_burst_o      (wr_burst_o),
      .wr_beat_valid_o (wr_beat_valid_o),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (wr_beat_o),
      .wr_done_i       (wr_done_i),
      .ecc_err_o       (drain_ecc_err),
      .lane_err_o      (drain_lane_err),
      .bus_err_o       (bus_err),
      .corrected_o     (drain_corrected),
      .verified_wait_o (verified_wait_o)
  );

  // ---------------------------------------------------------------------------
  // Load lookup
  // ---------------------------------------------------------------------------

  kun_err_t lookup_addr_err;
  kun_err_t lookup_lane_err;
  logic     lookup_corrected;

  kun_sb_lookup #(
      .DEPTH(DEPTH)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (running),
      .flush_i       (flush_i),
      .stop_i        (read_stop_i),
      .ld_valid_i    (ld_valid_i),
      .ld_ready_o    (ld_ready_o),
      .ld_req_i      (ld_req_i),
      .ld_rsp_o      (ld_rsp_o),
      .bus_ld_valid_o(bus_ld_valid_o),
      .bus_ld_ready_i(bus_ld_ready_i),
      .bus_ld_req_o  (bus_ld_req_o),
      .bus_ld_rsp_i  (bus_ld_rsp_i),
      .entry_valid_i (valid_q),
      .entry_addr_i  (addr_code_q),
      .entry_strb_i  (strb_q),
      .entry_lane_i  (lane_code_q),
      .entry_epoch_i (epoch_q),
      .position_i    (tail_idx),
      .taken_o       (lookup_taken),
      .addr_err_o    (lookup_addr_err),
      .lane_err_o    (lookup_lane_err),
      .corrected_o   (lookup_corrected)
  );

  // ---------------------------------------------------------------------------
  // Drain-point wait
  // ---------------------------------------------------------------------------

  kun_sb_wait #(
      .DEPTH(DEPTH)
  ) u_wait (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wait_i        (wait_i),
      .entry_valid_i (valid_q),
      .entry_device_i(device_q),
      .entry_addr_i  (addr_code_q),
      .empty_i       (empty_o),
      .clear_o       (wait_clear_o)
  );

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------

  // Each source holds one pending report, and one report leaves per cycle. A
  // report from a source that is still pending is dropped, because the first
  // one already escalates.

  kun_err_t [NUM_ERR-1:0] err_new;
  kun_err_t [NUM_ERR-1:0] pend_q;
  kun_err_t [NUM_ERR-1:0] pend_d;
  kun_err_t               err_q;
  kun_err_t               err_d;
  logic     [  CNT_W-1:0] corrected_count_q  /* verilator public_flat_rd */;

  assign err_new = {lookup_lane_err, lookup_addr_err, drain_lane_err, drain_ecc_err, bus_err};

  always_comb begin
    pend_d = pend_q;
    err_d  = '0;
    for (int s = NUM_ERR - 1; s >= 0; s--) begin
      if (pend_q[s].valid) begin
        err_d = pend_q[s];
      end
    end
    for (int s = 0; s < NUM_ERR; s++) begin
      if (pend_q[s].valid && (err_d == pend_q[s])) begin
        pend_d[s].valid = 1'b0;
      end
    end
    for (int s = 0; s < NUM_ERR; s++) begin
      if (err_new[s].valid && !pend_d[s].valid) begin
        pend_d[s] = err_new[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q            <= '0;
      err_q             <= '0;
      corrected_count_q <= '0;
    end else begin
      pend_q            <= pend_d;
      err_q             <= err_d;
      corrected_count_q <= corrected_count_q + CNT_W'(drain_corrected) + CNT_W'(lookup_corrected);
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(depth_power_of_two, (DEPTH >= 2) && (DEPTH == 2 ** IDX_W))

  `KUN_ASSERT(no_push_when_full, store_fire |-> ((tail_q - head_q) < ptr_t'(DEPTH)), clk_i, rst_ni)

  `KUN_ASSERT(issue_only_verified, drain_read |-> (valid_q[drain_idx] && verified_q[drain_idx]),
              clk_i, rst_ni)

  `KUN_ASSERT(
      second_issue_only_verified,
      drain_read_two |-> (drain_read && valid_q[drain_next_idx] && verified_q[drain_next_idx] && !issued_q[drain_next_idx]),
      clk_i, rst_ni)

  `KUN_ASSERT(free_only_issued, free |-> (issued_q[head_idx] && valid_q[head_idx]), clk_i, rst_ni)

  `KUN_ASSERT(drain_within_queue, (drain_ptr - head_q) <= (tail_q - head_q), clk_i, rst_ni)

  logic [DEPTH-1:0] verified_gap;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      verified_gap[i] = valid_q[i] && verified_q[i] && (idx_t'(i) != head_idx) &&
          !verified_q[(i+DEPTH-1)%DEPTH];
    end
  end

  `KUN_ASSERT(verified_run_from_head, verified_gap == '0, clk_i, rst_ni)

  // The epoch a late boundary opens verifies only after a later boundary has
  // closed it, so the retag lands before a verification can use the new tag.
  // Older epochs may verify in the retag cycle, because their tags are not
  // touched.
  `KUN_ASSERT(no_verify_during_retag,
              retag |-> !(verified_i.valid && (verified_i.epoch == retag_epoch)), clk_i, rst_ni)

  // Rollback
  `KUN_ASSERT(no_store_while_squashing, (squash_i || take_block) |-> !alloc, clk_i, rst_ni)

  // The count restarts at the target, so no store may be counted with it
  `KUN_ASSERT(no_store_at_count_load, count_load_i |-> !store_fire, clk_i, rst_ni)

  // Entries are valid exactly from the head to the tail, except in the cycle
  // that rebuilds the tail after a squash
  `KUN_ASSERT(valid_run_head_to_tail, !squash_fix_q |-> ((tail_q - head_q) == ptr_t'($countones
                                      (valid_q))), clk_i, rst_ni)

  // Entries a lookup in flight compared are not rewritten
`ifndef SYNTHESIS
  logic [DEPTH-1:0] seen_q;
  logic [DEPTH-1:0] seen_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= '0;
      seen_prev_q <= '0;
    end else begin
      seen_q      <= lookup_taken ? valid_q : '0;
      seen_prev_q <= seen_q;
    end
  end

  `KUN_ASSERT(no_reuse_under_lookup, alloc |-> !(seen_q[tail_idx] || seen_prev_q[tail_idx]), clk_i,
              rst_ni)
`endif

  `KUN_COVER(buffer_full, full, clk_i, rst_ni)

  `KUN_COVER(reuse_held_by_lookup,
             st_valid_i && running && !take_block && ((tail_q - head_q) != ptr_t'(DEPTH)) && full,
             clk_i, rst_ni)

  `KUN_COVER(squash_with_verified, squash_i && (|(valid_q & verified_q)), clk_i, rst_ni)

  // Single-expression forms of the store gate and the in-order drain. They are
  // kept in simulation and, with FORMAL defined, in a synthesis front end that
  // defines SYNTHESIS, so the formal harness can prove them.
`ifndef SYNTHESIS
  `define KUN_SB_PROVE
`endif
`ifdef FORMAL
  `define KUN_SB_PROVE
`endif

`ifdef KUN_SB_PROVE
  store_gate_formal :
  assert property (@(posedge clk_i) !rst_ni || ((issued_q & ~verified_q) == '0));

  drain_gate_formal :
  assert property (@(posedge clk_i) !rst_ni || !drain_read || verified_q[drain_idx]);

  second_gate_formal :
  assert property (@(posedge clk_i) !rst_ni || !drain_read_two || verified_q[drain_next_idx]);

  for (genvar i = 0; i < DEPTH; i++) begin : g_order_formal
    // Issued entries are exactly those from the head up to the drain pointer.
    ptr_t age;

    assign age = {1'b0, idx_t'(idx_t'(i) - head_idx)};

    in_order_formal :
    assert property (@(posedge clk_i) !rst_ni || !valid_q[i] ||
                     (issued_q[i] == (age < (drain_ptr - head_q))));
  end
  `undef KUN_SB_PROVE
`endif

  // Store gate, drain order and squash. The store-gate proof (Verification
  // Plan, section 6) holds the same properties against a reference model.
  logic [DEPTH-1:0] freed;
  logic [DEPTH-1:0] live_run;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      freed[i] = free && ((FREE_W + IDX_W)'(idx_t'(idx_t'(i) - head_idx)) <
                          (FREE_W + IDX_W)'(free_count));
      live_run[i] = {1'b0, idx_t'(idx_t'(i) - head_idx)} < (tail_q - head_q);
    end
  end

  `KUN_ASSERT(
      issue_once_in_order,
      drain_read |-> (!issued_q[drain_idx] && ((drain_ptr == head_q) || issued_q[idx_t'(drain_idx-idx_t'(1))])),
      clk_i, rst_ni)

  `KUN_ASSERT(free_only_read, (freed & ~(valid_q & issued_q)) == '0, clk_i, rst_ni)

  `KUN_ASSERT(entries_from_head_to_tail, !squash_fix_q |-> (valid_q == live_run), clk_i, rst_ni)

  `KUN_ASSERT(squash_drops_unverified, squash_i |=> ((valid_q & ~verified_q) == '0), clk_i, rst_ni)

  `KUN_ASSERT(squash_drops_no_verified, squash_i |=> ((($past(valid_q & verified_d & ~freed)
                                        ) & ~valid_q) == '0), clk_i, rst_ni)

  for (genvar i = 0; i < DEPTH; i++) begin : g_gate_assert
    `KUN_ASSERT(verified_by_own_epoch,
                (valid_q[i] && !verified_q[i]) |=> (!verified_q[i] || $past(
                    verified_i.valid && (verified_i.epoch == epoch_q[i])
                )),
                clk_i, rst_ni)

    // A late boundary's stores are retagged in the cycle after it, so their
    // old epoch must not verify in that cycle.
    `KUN_ASSERT(no_verify_of_retagged,
                retag_hit[i] |-> !(verified_i.valid && (verified_i.epoch == epoch_q[i])), clk_i,
                rst_ni)
  end

  // Corrected upsets toward the event counters
  logic ecc_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_q <= 1'b0;
    end else begin
      ecc_corrected_q <= drain_corrected || lookup_corrected;
    end
  end

  assign ecc_corrected_o = ecc_corrected_q;

endmodule
