// =============================================================================
// kun_sb_formal.sv
// Store-gate proof harness at four entries
// =============================================================================

module kun_sb_formal
  import kun_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input kun_cfg_t      cfg_i,
    input kun_mode_e     mode_i,
    input logic          st_valid_i,
    input kun_dreq_t     st_req_i,
    input logic          st_device_i,
    input logic          ld_valid_i,
    input kun_dreq_t     ld_req_i,
    input logic          bus_ld_ready_i,
    input kun_ld_rsp_t   bus_ld_rsp_i,
    input logic          wr_burst_ready_i,
    input logic          wr_beat_ready_i,
    input kun_wr_done_t  wr_done_i,
    input kun_boundary_t boundary_i,
    input kun_verified_t verified_i,
    input logic          squash_i,
    input logic          flush_i,
    input logic          read_stop_i,
    input logic          count_load_i,
    input kun_target_t   target_i,
    input kun_sb_wait_t  wait_i
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned LIVE = 4;
  localparam int unsigned LIVE_W = $clog2(LIVE + 1);
  localparam int unsigned AHEAD = 16;
  localparam int unsigned QUEUE = 2 * MAX_BURST_BEATS;
  localparam int unsigned START = NUM_SLOTS;
  localparam int unsigned START_W = $clog2(START);

  typedef logic [STORE_SEQ_W-1:0] seq_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // Store numbers are compared as distances, so the 32-bit counts may wrap
  function automatic logic seq_le(input seq_t a, input seq_t b);
    seq_t diff;
    diff = b - a;
    return !diff[STORE_SEQ_W-1];
  endfunction

  function automatic kun_epoch_t next_epoch(input kun_epoch_t epoch);
    kun_epoch_t next;
    if (epoch.slot == SLOT_W'(NUM_SLOTS - 1)) begin
      next.wrap = ~epoch.wrap;
      next.slot = '0;
    end else begin
      next.wrap = epoch.wrap;
      next.slot = epoch.slot + 1'b1;
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic          st_ready;
  logic          wr_burst_valid;
  kun_wr_burst_t wr_burst;
  logic          wr_beat_valid;
  kun_wr_beat_t  wr_beat;

  kun_store_buffer #(
      .DEPTH(DEPTH)
  ) u_store_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .mode_i          (mode_i),
      .st_valid_i      (st_valid_i),
      .st_ready_o      (st_ready),
      .st_req_i        (st_req_i),
      .st_device_i     (st_device_i),
      .ld_valid_i      (ld_valid_i),
      .ld_ready_o      (),
      .ld_req_i        (ld_req_i),
      .ld_rsp_o        (),
      .bus_ld_valid_o  (),
      .bus_ld_ready_i  (bus_ld_ready_i),
      .bus_ld_req_o    (),
      .bus_ld_rsp_i    (bus_ld_rsp_i),
      .wr_burst_valid_o(wr_burst_valid),
      .wr_burst_ready_i(wr_burst_ready_i),
      .wr_burst_o      (wr_burst),
      .wr_beat_valid_o (wr_beat_valid),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (wr_beat),
      .wr_done_i       (wr_done_i),
      .boundary_i      (boundary_i),
      .verified_i      (verified_i),
      .squash_i        (squash_i),
      .flush_i         (flush_i),
      .read_stop_i     (read_stop_i),
      .count_load_i    (count_load_i),
      .target_i        (target_i),
      .wait_i          (wait_i),
      .wait_clear_o    (),
      .used_o          (),
      .taken_seq_o     (),
      .empty_o         (),
      .err_o           (),
      .ecc_corrected_o (),
      .verified_wait_o ()
  );

  // Internal state read by the invariants
  logic       [DEPTH-1:0] valid;
  logic       [DEPTH-1:0] verified;
  logic       [DEPTH-1:0] issued;
  kun_epoch_t [DEPTH-1:0] entry_epoch;
  ptr_t                   head;
  ptr_t                   head_prev;
  ptr_t                   head_prev2;
  logic       [      1:0] lookup_age;
  ptr_t                   tail;
  logic                   squash_fix;
  logic                   drain_read;
  ptr_t                   drain_ptr;
  logic                   free;
  logic       [      3:0] free_count;

  assign valid       = u_store_buffer.valid_q;
  assign verified    = u_store_buffer.verified_q;
  assign issued      = u_store_buffer.issued_q;
  assign entry_epoch = u_store_buffer.epoch_q;
  assign head        = u_store_buffer.head_q;
  assign head_prev   = u_store_buffer.head_prev_q;
  assign head_prev2  = u_store_buffer.head_prev2_q;
  assign lookup_age  = u_store_buffer.lookup_age_q;
  assign tail        = u_store_buffer.tail_q;
  assign squash_fix  = u_store_buffer.squash_fix_q;
  assign drain_read  = u_store_buffer.drain_read;
  assign drain_ptr   = u_store_buffer.drain_ptr;
  assign free        = u_store_buffer.free;
  assign free_count  = u_store_buffer.free_count;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Reset in the first cycle only, so the reference below starts with the
  // design
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
  end

  // FIFO readies rise in the second cycle after reset
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference: stores by number, live epochs by start
  // ---------------------------------------------------------------------------

  // Stores are numbered in the order the buffer takes them, as the boundary's
  // store sequence counts them. The buffer holds numbers free_n to tail_n - 1,
  // the drain has read up to read_n - 1, and every number below the oldest
  // live epoch's start has verified. The live list holds the unverified
  // epochs, oldest first, the last one open.

  seq_t                          count_n;
  seq_t                          tail_n;
  seq_t                          tail_fix_n;
  seq_t                          free_n;
  seq_t                          free_prev_n;
  seq_t                          free_prev2_n;
  seq_t                          reuse_n;
  seq_t                          read_n;
  logic                          squashed_q;
  logic       [    LIVE_W-1:0] live_n;
  kun_epoch_t [      LIVE-1:0] live_epoch;
  seq_t       [      LIVE-1:0] live_start;
  logic       [      LIVE-1:0] live_pend;
  logic       [      LIVE-1:0] live_new;
  logic                        late_q;
  seq_t                        late_count;
  logic       [STORE_SEQ_W:0]  bursts_written;

  logic                        store_fire;
  logic                        alloc;
  logic                        boundary;
  logic                        bypass;
  logic                        late;
  logic                        ahead;
  logic                        verify;
  kun_epoch_t                  open_epoch;
  seq_t                        open_start;
  seq_t                        verify_next;
  logic                        aw_fire;
  logic                        w_last_fire;

  assign store_fire  = st_valid_i && st_ready;
  assign alloc       = store_fire && !squash_i;
  assign boundary    = boundary_i.valid;
  assign bypass      = boundary && (boundary_i.store_seq == count_n);
  assign late        = boundary && !seq_le(count_n, boundary_i.store_seq);
  assign ahead       = boundary && !bypass && !late;
  assign verify      = verified_i.valid;
  assign open_epoch  = live_epoch[live_n-1];
  assign open_start  = live_start[live_n-1];
  assign verify_next = live_start[1];
  assign aw_fire     = wr_burst_valid && wr_burst_ready_i;
  assign w_last_fire = wr_beat_valid && wr_beat_ready_i && wr_beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_n        <= '0;
      tail_n         <= '0;
      tail_fix_n     <= '0;
      free_n         <= '0;
      free_prev_n    <= '0;
      free_prev2_n   <= '0;
      read_n         <= '0;
      squashed_q     <= 1'b0;
      live_n         <= LIVE_W'(1);
      live_epoch     <= '0;
      live_start     <= '0;
      live_pend      <= '0;
      live_new       <= '0;
      late_q         <= 1'b0;
      late_count     <= '0;
      bursts_written <= '0;
    end else begin
      kun_epoch_t [LIVE-1:0] epoch_d;
      seq_t       [LIVE-1:0] start_d;
      logic       [LIVE-1:0] pend_d;
      logic       [LIVE-1:0] new_d;
      logic       [LIVE_W-1:0] n_d;

      epoch_d = live_epoch;
      start_d = live_start;
      n_d     = live_n;
      new_d   = '0;

      // A pending start is consumed in the cycle the count reaches it
      for (int k = 0; k < LIVE; k++) begin
        pend_d[k] = live_pend[k] && (live_start[k] != count_n);
      end

      // Verification pops the oldest live epoch
      if (verify) begin
        for (int k = 0; k < LIVE - 1; k++) begin
          epoch_d[k] = epoch_d[k+1];
          start_d[k] = start_d[k+1];
          pend_d[k]  = pend_d[k+1];
        end
        pend_d[LIVE-1] = 1'b0;
        n_d = n_d - 1'b1;
      end

      if (boundary) begin
        epoch_d[n_d] = boundary_i.epoch;
        start_d[n_d] = boundary_i.store_seq;
        pend_d[n_d]  = ahead;
        new_d[n_d]   = 1'b1;
        n_d          = n_d + 1'b1;
      end

      // A restore reopens the oldest live epoch and frees the younger ones
      if (count_load_i) begin
        n_d    = LIVE_W'(1);
        pend_d = '0;
      end

      live_epoch  <= epoch_d;
      live_start  <= start_d;
      live_pend   <= pend_d;
      live_new    <= new_d;
      live_n      <= n_d;

      count_n     <= count_load_i ? target_i.store_seq : count_n + seq_t'(store_fire);
      free_prev_n  <= free_n;
      free_prev2_n <= free_prev_n;
      free_n      <= free_n + (free ? seq_t'(free_count) : '0);
      read_n      <= read_n + seq_t'(drain_read) + seq_t'(u_store_buffer.drain_read_two);

      // A squash keeps the verified numbers, those below the oldest live start
      if (squash_i) begin
        tail_n     <= start_d[0];
        tail_fix_n <= tail_n;
        squashed_q <= 1'b1;
      end else begin
        tail_n <= tail_n + seq_t'(alloc);
      end
      if (count_load_i) begin
        squashed_q <= 1'b0;
      end

      late_q         <= late;
      late_count     <= count_n;
      bursts_written <= bursts_written + (STORE_SEQ_W + 1)'(w_last_fire) -
          (STORE_SEQ_W + 1)'(wr_done_i.valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Boundaries open the next epoch at a non-decreasing store number, at
      // most AHEAD stores past the taken count, while a slot is free and no
      // rollback is under way
      if (boundary) begin
        assume (live_n < LIVE_W'(LIVE) && !squashed_q && !squash_i && !count_load_i);
        assume (boundary_i.epoch == next_epoch(open_epoch));
        assume (seq_le(open_start, boundary_i.store_seq));
        assume (seq_le(boundary_i.store_seq, count_n + seq_t'(AHEAD)));
      end

      // Verification in order, for the oldest closed epoch once its stores
      // have been taken, and not before the second cycle after its close
      if (verify) begin
        assume (live_n >= LIVE_W'(2) && !live_new[1] && !squashed_q);
        assume (verified_i.epoch == live_epoch[0]);
        assume (seq_le(verify_next, count_n));
      end

      // The cores are halted from the squash to the restore
      if (squashed_q) begin
        assume (!st_valid_i);
      end
      if (count_load_i) begin
        assume (squashed_q && !squash_i);
        assume (target_i.epoch == live_epoch[0] && target_i.store_seq == live_start[0]);
      end

      // A write response only for a burst whose last beat has been sent
      if (wr_done_i.valid) begin
        assume (bursts_written != '0);
      end
    end
  end

  // Store numbers as distances from the oldest one held, so every compare
  // below is exact

  seq_t            rel_read;
  seq_t            rel_tail;
  seq_t            rel_tail_fix;
  seq_t            rel_count;
  seq_t            rel_late;
  seq_t [LIVE-1:0] rel_start;
  seq_t            rel_open;

  // Head that allocation counts from, held while a lookup is in flight
  assign reuse_n = lookup_age[1] ? free_prev2_n : (lookup_age[0] ? free_prev_n : free_n);

  always_comb begin
    rel_read     = read_n - free_n;
    rel_tail     = tail_n - free_n;
    rel_tail_fix = tail_fix_n - free_n;
    rel_count    = count_n - free_n;
    rel_late     = late_count - free_n;
    for (int k = 0; k < LIVE; k++) begin
      rel_start[k] = live_start[k] - free_n;
    end
    rel_open = open_start - free_n;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // No store leaves before its epoch verifies
      gate : assert (!drain_read || rel_read < rel_start[0]);

      // Verified stores leave exactly once and in order: the drain reads the
      // next number, which the buffer still holds, and frees only numbers it
      // has read
      order : assert (!drain_read || (drain_ptr == ptr_t'(read_n) && rel_read < rel_tail));
      free_read : assert (!free || seq_t'(free_count) <= rel_read);
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (rst_ni) begin
      cover (drain_read && late_q);
      cover (squash_i && |(valid & verified) && |(valid & ~verified));
      cover (squash_fix && drain_read);
      cover (free && free_count == 4'd2);
      cover (count_load_i && |valid);
      cover (store_fire && |u_store_buffer.u_epoch.match);
      cover (verify && u_store_buffer.u_epoch.retag_q);
      cover (u_store_buffer.drain_read_two && free);
      cover (u_store_buffer.u_drain.hdr_pushes == 2'd2);
      cover (u_store_buffer.u_drain.w_fire && wr_beat.strb == '0);
      cover (u_store_buffer.u_drain.drop_fire);
      cover (u_store_buffer.u_drain.drop_fire && u_store_buffer.u_drain.device_drop);
    end
  end

  // A squash keeps exactly the verified stores: the buffer holds the numbers
  // from the oldest unfreed one to the tail, which a squash sets to the
  // oldest live start
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    idx_t age;

    assign age = idx_t'(i) - idx_t'(free_n);

    always_comb begin
      if (rst_ni) begin
        holds : assert (valid[i] == (seq_t'(age) < rel_tail));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Strengthening invariants
  // ---------------------------------------------------------------------------

  // Induction starts from any state that satisfies the assertions, so each
  // register that the properties depend on is tied to the reference here.

  // Reference bookkeeping
  logic [     3:0] pend_total;
  kun_epoch_t      absorbed_epoch;

  always_comb begin
    pend_total = '0;
    absorbed_epoch = live_epoch[0];
    for (int k = 0; k < LIVE; k++) begin
      pend_total += 4'(live_pend[k]);
      if (k < int'(live_n) && !live_pend[k]) begin
        absorbed_epoch = live_epoch[k];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      live_size : assert (live_n >= LIVE_W'(1) && live_n <= LIVE_W'(LIVE));
      oldest_absorbed : assert (!live_pend[0]);
      newest_in_reach : assert (rel_open <= rel_count + seq_t'(AHEAD));

      // Store numbers in order
      numbers_ordered : assert (rel_read <= rel_start[0] && rel_start[0] <= rel_tail &&
                                rel_tail <= seq_t'(DEPTH) && rel_tail <= rel_count &&
                                rel_count <= seq_t'(DEPTH + 1));
      prev_ordered : assert ((free_prev_n - free_prev2_n) <= (free_n - free_prev2_n) &&
                             (free_n - free_prev2_n) <= (tail_n - free_prev2_n) &&
                             (free_n - free_prev_n) <= seq_t'(DEPTH) &&
                             (free_prev_n - free_prev2_n) <= seq_t'(DEPTH));
      reuse_room : assert ((tail_n - reuse_n) <= seq_t'(DEPTH));
      tail_is_count : assert (squashed_q ? (rel_tail == rel_start[0]) : (rel_tail == rel_count));
      count_mirror : assert (u_store_buffer.u_epoch.count_q == count_n &&
                             u_store_buffer.u_epoch.count_next_q == count_n + 1'b1);

      // Pointers
      head_mirror : assert (head == ptr_t'(free_n) && head_prev == ptr_t'(free_prev_n) &&
                            head_prev2 == ptr_t'(free_prev2_n));
      read_mirror : assert (drain_ptr == ptr_t'(read_n));
      fix_after_squash : assert (!squash_fix || squashed_q);
      tail_mirror : assert (squash_fix ? (tail == ptr_t'(tail_fix_n) && rel_tail <= rel_tail_fix &&
                                          rel_tail_fix <= seq_t'(DEPTH)) :
                            (tail == ptr_t'(tail_n)));
      issued_verified : assert ((issued & ~verified) == '0);
    end
  end

  for (genvar k = 0; k < LIVE; k++) begin : g_live_inv
    always_comb begin
      if (rst_ni) begin
        if (k >= int'(live_n)) begin
          live_unused : assert (!live_pend[k] && !live_new[k]);
        end else begin
          pend_above_count : assert (live_pend[k] ? rel_count <= rel_start[k] :
                                     rel_start[k] <= rel_count);
          new_is_newest : assert (!live_new[k] || k == int'(live_n) - 1);
        end
        if (k + 1 < int'(live_n)) begin
          live_chain : assert (live_epoch[(k+1)%LIVE] == next_epoch(live_epoch[k]) &&
                               rel_start[k] <= rel_start[(k+1)%LIVE] &&
                               (!live_pend[k] || live_pend[(k+1)%LIVE]));
        end
      end
    end
  end

  // Epoch of each unverified entry. A late boundary's stores keep the open
  // epoch's tag until the retag in the next cycle.
  function automatic kun_epoch_t tag_of(input seq_t number);
    kun_epoch_t tag;
    tag = live_epoch[0];
    for (int k = 1; k < LIVE; k++) begin
      if (k < int'(live_n) && rel_start[k] <= number - free_n) begin
        tag = live_epoch[k];
      end
    end
    if (late_q && rel_open <= number - free_n && number - free_n < rel_late) begin
      tag = live_epoch[live_n-2];
    end
    return tag;
  endfunction

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry_inv
    idx_t age;
    seq_t number;

    assign age    = idx_t'(i) - idx_t'(free_n);
    assign number = free_n + seq_t'(age);

    always_comb begin
      if (rst_ni && valid[i]) begin
        verified_bit : assert (verified[i] == (seq_t'(age) < live_start[0] - free_n));
        issued_bit : assert (issued[i] == (seq_t'(age) < read_n - free_n));
        if (!verified[i]) begin
          entry_tag : assert (entry_epoch[i] == tag_of(number));
        end
      end
    end
  end

  // Start table of the epoch unit: the pending starts are the newest live
  // entries, in the order written
  typedef struct packed {
    logic [STORE_SEQ_W-1:0] seq;
    kun_epoch_t             epoch;
  } kun_sb_start_t;

  kun_sb_start_t [START-1:0]   table_start;
  logic   [START-1:0]   table_pend;
  logic   [START_W-1:0] table_wr;

  assign table_start = u_store_buffer.u_epoch.start_q;
  assign table_pend  = u_store_buffer.u_epoch.pending_q;
  assign table_wr    = u_store_buffer.u_epoch.wr_q;

  always_comb begin
    if (rst_ni) begin
      current_epoch : assert (u_store_buffer.u_epoch.current_q == absorbed_epoch);

      // Retag of a late boundary's stores
      retag_mirror : assert (u_store_buffer.u_epoch.retag_q == late_q);
      if (late_q) begin
        retag_state : assert (
            live_n >= LIVE_W'(2) && live_new[live_n-1] && !squashed_q &&
            rel_open < rel_late && rel_late <= rel_count &&
            (count_n == late_count || count_n == late_count + 1'b1) &&
            u_store_buffer.u_epoch.retag_epoch_q == open_epoch &&
            u_store_buffer.retag_tail_q == idx_t'(late_count) &&
            u_store_buffer.u_epoch.retag_count_q == idx_t'(late_count - open_start) &&
            u_store_buffer.u_epoch.retag_all_q == ((late_count - open_start) >= seq_t'(DEPTH)));
      end
    end
  end

  for (genvar j = 0; j < START; j++) begin : g_table_inv
    logic [START_W-1:0] row;

    assign row = table_wr - START_W'(j) - 1'b1;

    always_comb begin
      if (rst_ni) begin
        table_pending : assert (table_pend[row] == (j < int'(pend_total)));
        if (j < int'(pend_total)) begin
          table_row : assert (table_start[row].seq == live_start[live_n-LIVE_W'(j)-1'b1] &&
                              table_start[row].epoch == live_epoch[live_n-LIVE_W'(j)-1'b1]);
        end
      end
    end
  end

  // Drain pipeline. The numbers read and not freed run, oldest first,
  // through the bursts waiting for their write response, the headers not
  // yet sent, the open burst, the decode stage and the read stage. Each
  // queued burst carries the number of its first store, so every invariant
  // below links neighbours and needs no sum over a queue. The buffer holds
  // at most DEPTH numbers, so no queue of the drain can fill.
  localparam int unsigned QPTR_W = $clog2(QUEUE);
  localparam int unsigned QCNT_W = $clog2(QUEUE + 1);

  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [QCNT_W-1:0] qcnt_t;

  // Numbers near the oldest one held
  typedef logic [5:0] near_t;

  kun_sb_pkg::kun_sb_header_t [QUEUE-1:0]      hdr_mem;
  kun_sb_pkg::kun_sb_header_t [      1:0]      hdr_in;
  logic                       [QUEUE-1:0][3:0] out_mem;
  logic                       [QUEUE-1:0][2:0] len_mem;
  qptr_t                                       hdr_rd;
  qptr_t                                       hdr_wr;
  qptr_t                                       out_rd;
  qptr_t                                       out_wr;
  qptr_t                                       len_rd;
  qcnt_t                                       hdr_count;
  qcnt_t                                       beat_count;
  qcnt_t                                       len_count;
  qcnt_t                                       out_count;
  logic                       [      1:0]      hdr_pushes;
  logic                                        open;
  logic                       [      1:0]      rd_valid;
  logic                       [      1:0]      dc_valid;
  near_t                                       rd_stores;
  near_t                                       dc_stores;
  logic                                        fetch_valid;
  logic                                        check_valid;
  logic                       [      2:0]      w_count;

  assign hdr_mem     = u_store_buffer.u_drain.hq_mem_q;
  assign hdr_in      = u_store_buffer.u_drain.hdr_in;
  assign hdr_rd      = u_store_buffer.u_drain.hq_rd_q;
  assign hdr_wr      = u_store_buffer.u_drain.hq_wr_q;
  assign hdr_count   = u_store_buffer.u_drain.hq_count_q;
  assign hdr_pushes  = u_store_buffer.u_drain.hdr_pushes;
  assign out_mem     = u_store_buffer.u_drain.u_outstanding.mem_q;
  assign out_rd      = u_store_buffer.u_drain.u_outstanding.rd_ptr_q;
  assign out_wr      = u_store_buffer.u_drain.u_outstanding.wr_ptr_q;
  assign out_count   = u_store_buffer.u_drain.u_outstanding.count_q;
  assign len_mem     = u_store_buffer.u_drain.u_length.mem_q;
  assign len_rd      = u_store_buffer.u_drain.u_length.rd_ptr_q;
  assign len_count   = u_store_buffer.u_drain.u_length.count_q;
  assign beat_count  = u_store_buffer.u_drain.u_beat.count_q;
  assign open        = u_store_buffer.u_drain.open_q;
  assign rd_valid    = u_store_buffer.u_drain.rd_valid_q;
  assign dc_valid    = u_store_buffer.u_drain.dc_valid_q;
  assign rd_stores   = near_t'(rd_valid[0]) + near_t'(rd_valid[1]);
  assign dc_stores   = near_t'(dc_valid[0]) + near_t'(dc_valid[1]);
  assign fetch_valid = u_store_buffer.u_drain.fetch_valid_q;
  assign check_valid = u_store_buffer.u_drain.check_valid_q;
  assign w_count     = u_store_buffer.u_drain.w_count_q;

  // First store number of each queued burst and of the open burst
  near_t [QUEUE-1:0] hdr_first;
  near_t [QUEUE-1:0] out_first;
  near_t             open_first;
  near_t             dc_number;
  near_t             oldest;
  near_t [      2:0] built_first;

  assign dc_number = near_t'(read_n) - rd_stores - dc_stores;
  assign oldest    = near_t'(free_n);

  // The bursts closed in a cycle cover consecutive numbers from the open
  // burst, or from the oldest decoded store when none is open
  always_comb begin
    built_first[0] = open ? open_first : dc_number;
    for (int k = 0; k < 2; k++) begin
      built_first[k+1] = built_first[k] +
          ((hdr_pushes > 2'(k)) ? near_t'(hdr_in[k].burst.beats_m1) + 1'b1 : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_first  <= '0;
      out_first  <= '0;
      open_first <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (hdr_pushes > 2'(k)) begin
          hdr_first[qptr_t'(hdr_wr+qptr_t'(k))] <= built_first[k];
        end
      end
      open_first <= built_first[2];
      if (u_store_buffer.u_drain.u_outstanding.push) begin
        out_first[out_wr] <= hdr_first[hdr_rd];
      end
    end
  end

  // Beat path: numbers whose data has been read, and whose beat has left
  seq_t  beat_n;
  seq_t  popped_n;
  qptr_t len_first;

  assign len_first = out_rd + qptr_t'(out_count - len_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_n   <= '0;
      popped_n <= '0;
    end else begin
      beat_n   <= beat_n + seq_t'(u_store_buffer.u_drain.beat_read);
      popped_n <= popped_n + seq_t'(u_store_buffer.u_drain.beat_pop);
    end
  end

  // Ends of the runs, as distances from the oldest number held
  qptr_t out_last;
  qptr_t hdr_last;
  near_t rel_sent;
  near_t rel_queued;
  near_t rel_built;
  seq_t  rel_beat;
  seq_t  rel_popped;

  assign out_last   = out_wr - 1'b1;
  assign hdr_last   = hdr_wr - 1'b1;
  assign rel_sent   = (out_count != '0) ? out_first[out_last] + near_t'(out_mem[out_last]) -
      oldest : '0;
  assign rel_queued = (hdr_count != '0) ? hdr_first[hdr_last] +
      near_t'(hdr_mem[hdr_last].burst.beats_m1) + 1'b1 - oldest : rel_sent;
  assign rel_built  = open ? open_first + near_t'(u_store_buffer.u_drain.open_beats_q) + 1'b1 -
      oldest : rel_queued;
  assign rel_beat   = beat_n - free_n;
  assign rel_popped = popped_n - free_n;

  function automatic logic fifo_ok(input qcnt_t count, input qptr_t wr, input qptr_t rd,
                                   input logic ready);
    return (count <= qcnt_t'(QUEUE)) && (qptr_t'(count) == qptr_t'(wr - rd)) &&
        ((ready == (count != qcnt_t'(QUEUE))) || (!ready && count == '0 && !settled_q));
  endfunction

  // Store gate and single write on the bus
  logic aw_fire_burst;
  logic w_fire;

  assign aw_fire_burst = u_store_buffer.u_drain.aw_fire;
  assign w_fire        = u_store_buffer.u_drain.w_fire;

  always_comb begin
    if (rst_ni) begin
      // The two reads of a cycle take the next two numbers, both verified
      gate_two : assert (!u_store_buffer.drain_read_two ||
                         (drain_read && rel_read + 1'b1 < rel_start[0] &&
                          rel_read + 1'b1 < rel_tail));

      // A burst goes out only over numbers already read, and a beat, with
      // or without strobes, only for the next number after the last beat
      aw_gate : assert (!aw_fire_burst || seq_t'(rel_queued) <= rel_read);
      w_gate : assert (!w_fire || rel_popped < rel_beat);

      // A device store's address goes out only with its own decoded beat at
      // the head of the beat queue, and that beat not marked for drop
      device_after_beat : assert (!(aw_fire_burst && wr_burst.device) ||
                                  (len_count == '0 && beat_count != '0 &&
                                   seq_t'(near_t'(hdr_first[hdr_rd] - oldest)) == rel_popped &&
                                   !u_store_buffer.u_drain.beat_head.drop));
      free_after_beat : assert (!free || seq_t'(free_count) <= rel_popped +
                                seq_t'(u_store_buffer.u_drain.beat_pop));
    end
  end

  always_comb begin
    if (rst_ni) begin
      fifo_header : assert (hdr_count <= qcnt_t'(QUEUE) &&
                            qptr_t'(hdr_count) == qptr_t'(hdr_wr - hdr_rd));
      fifo_beat : assert (fifo_ok(beat_count, u_store_buffer.u_drain.u_beat.wr_ptr_q,
                                  u_store_buffer.u_drain.u_beat.rd_ptr_q,
                                  u_store_buffer.u_drain.u_beat.push_ready_q));
      fifo_length : assert (fifo_ok(len_count, u_store_buffer.u_drain.u_length.wr_ptr_q, len_rd,
                                    u_store_buffer.u_drain.u_length.push_ready_q));
      fifo_outstanding : assert (fifo_ok(out_count, out_wr, out_rd,
                                         u_store_buffer.u_drain.u_outstanding.push_ready_q));

      // Room, counted as the drain counts it before each read
      header_room : assert (hdr_count + qcnt_t'(rd_stores) + qcnt_t'(dc_stores) + qcnt_t'(open) <=
                            qcnt_t'(QUEUE));
      drain_room : assert (beat_count + qcnt_t'(fetch_valid) + qcnt_t'(check_valid) <=
                           qcnt_t'(QUEUE));
      pairs_in_order : assert (rd_valid != 2'b10 && dc_valid != 2'b10);

      // Header path numbers
      sent_from_oldest : assert (out_count == '0 || out_first[out_rd] == oldest);
      queued_after_sent : assert (hdr_count == '0 || hdr_first[hdr_rd] - oldest == rel_sent);
      open_after_queued : assert (!open || open_first - oldest == rel_queued);
      read_after_built : assert (rel_read == seq_t'(rel_built) + seq_t'(dc_stores) +
                                 seq_t'(rd_stores));
      runs_ordered : assert (rel_sent <= rel_queued && rel_queued <= rel_built &&
                             near_t'(hdr_count) <= rel_queued - rel_sent &&
                             near_t'(out_count) <= rel_sent);

      // Beat path numbers. The beats not yet written follow the bursts with
      // their data complete, and the oldest burst still short of data has
      // had w_count beats.
      beat_mirror : assert (u_store_buffer.u_drain.beat_ptr_q == ptr_t'(beat_n));
      beat_behind : assert (rel_beat <= rel_read && rel_popped <= rel_beat);
      beat_flow : assert (beat_n - popped_n == seq_t'(beat_count) + seq_t'(fetch_valid) +
                          seq_t'(check_valid));
      popped_place : assert (rel_popped == ((len_count != '0) ?
          seq_t'(near_t'(out_first[len_first] - oldest)) + seq_t'(w_count) : seq_t'(rel_sent)));
      w_count_range : assert ((len_count == '0) ? (w_count == '0) : (w_count <= len_mem[len_rd]));

      if (open) begin
        open_block : assert (
            4'(u_store_buffer.u_drain.open_addr_q[5:3]) +
            4'(u_store_buffer.u_drain.open_beats_q) <= 4'd7 &&
            u_store_buffer.u_drain.open_last_q ==
            u_store_buffer.u_drain.open_addr_q[5:3] + u_store_buffer.u_drain.open_beats_q);
        open_single : assert (!(u_store_buffer.u_drain.open_drop_q ||
                                u_store_buffer.u_drain.open_device_q) ||
                              u_store_buffer.u_drain.open_beats_q == '0);
      end
      reset_state : assert (settled_q || (hdr_count == '0 && beat_count == '0 && len_count == '0 &&
                                          out_count == '0 && !open && rd_valid == '0 &&
                                          dc_valid == '0 && !fetch_valid && !check_valid &&
                                          read_n == free_n && beat_n == free_n &&
                                          popped_n == free_n));
      axi_written : assert (out_count >= len_count &&
                            bursts_written == (STORE_SEQ_W + 1)'(out_count - len_count));
    end
  end

  for (genvar j = 0; j < QUEUE; j++) begin : g_queue_inv
    logic  hdr_held;
    logic  out_held;
    logic  len_held;
    qptr_t next;

    assign hdr_held = qcnt_t'(qptr_t'(qptr_t'(j) - hdr_rd)) < hdr_count;
    assign out_held = qcnt_t'(qptr_t'(qptr_t'(j) - out_rd)) < out_count;
    assign len_held = qcnt_t'(qptr_t'(qptr_t'(j) - len_rd)) < len_count;
    assign next     = qptr_t'(j) + 1'b1;

    always_comb begin
      if (rst_ni) begin
        if (out_held) begin
          sent_size : assert (out_mem[j] >= 4'd1 &&
                              out_first[j] - oldest + near_t'(out_mem[j]) <= rel_sent);
          if (qptr_t'(j) != out_last) begin
            sent_linked : assert (out_first[next] == out_first[j] + near_t'(out_mem[j]));
          end
        end
        if (len_held) begin
          len_matches : assert (4'(len_mem[j]) + 4'd1 ==
                                out_mem[qptr_t'(len_first + qptr_t'(qptr_t'(j) - len_rd))]);
        end
        if (hdr_held) begin
          drop_single : assert (!hdr_mem[j].drop || hdr_mem[j].burst.beats_m1 == '0);
          device_single : assert (!hdr_mem[j].burst.device || hdr_mem[j].burst.beats_m1 == '0);
          queued_room : assert (hdr_first[j] - oldest + near_t'(hdr_mem[j].burst.beats_m1) + 1'b1 +
                                near_t'(qptr_t'(hdr_last - qptr_t'(j))) <= rel_queued);
          if (qptr_t'(j) != hdr_last) begin
            queued_linked : assert (hdr_first[next] ==
                                    hdr_first[j] + near_t'(hdr_mem[j].burst.beats_m1) + 1'b1);
          end
        end
      end
    end
  end

endmodule
