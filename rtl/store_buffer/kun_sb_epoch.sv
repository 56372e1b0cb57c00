// =============================================================================
// kun_sb_epoch.sv
// Store sequence count and epoch of each new store
// =============================================================================

`include "kun_assert.svh"

module kun_sb_epoch
  import kun_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // Only the start fields of a boundary and of the rollback target are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kun_boundary_t boundary_i,
    input  logic          count_load_i,
    input  kun_target_t   target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          store_i,
    output kun_epoch_t    epoch_o
);

  localparam int unsigned NUM_START = NUM_SLOTS;
  localparam int unsigned START_IDX_W = SLOT_W;

  typedef struct packed {
    logic [STORE_SEQ_W-1:0] seq;
    kun_epoch_t             epoch;
  } start_t;

  // ---------------------------------------------------------------------------
  // Start table
  // ---------------------------------------------------------------------------

  // Boundaries are kept in arrival order until the store count reaches their
  // start. Several boundaries can share one start when an epoch holds no
  // store, and the newest of them names the epoch.

  start_t     [  NUM_START-1:0] start_q;
  logic       [  NUM_START-1:0] pending_q;
  logic       [  NUM_START-1:0] pending_d;
  logic       [START_IDX_W-1:0] wr_q;
  logic       [START_IDX_W-1:0] wr_d;
  logic       [STORE_SEQ_W-1:0] count_q;
  logic       [STORE_SEQ_W-1:0] count_d;
  kun_epoch_t                   current_q;
  kun_epoch_t                   current_d;
  logic       [  NUM_START-1:0] match;
  logic       [  NUM_START-1:0] newest;
  logic                         bypass;
  logic                         table_write;
  kun_epoch_t                   table_epoch;
  logic       [STORE_SEQ_W-1:0] lead;

  // Match on the next store's number
  always_comb begin
    for (int i = 0; i < NUM_START; i++) begin
      match[i] = pending_q[i] && (start_q[i].seq == count_q);
    end
    for (int i = 0; i < NUM_START; i++) begin
      newest[i] = match[i] && !(match[(i+1)%NUM_START] &&
                                (wr_q != START_IDX_W'((i + 1) % NUM_START)));
    end
  end

  always_comb begin
    table_epoch = '0;
    for (int i = 0; i < NUM_START; i++) begin
      table_epoch |= newest[i] ? start_q[i].epoch : '0;
    end
  end

  // A boundary that starts at the current count is taken in its own cycle.
  assign bypass = boundary_i.valid && (boundary_i.store_seq == count_q);

  always_comb begin
    if (bypass) begin
      epoch_o = boundary_i.epoch;
    end else if (|match) begin
      epoch_o = table_epoch;
    end else begin
      epoch_o = current_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  assign table_write = boundary_i.valid && (count_load_i || !bypass);

  always_comb begin
    pending_d = pending_q & ~match;
    wr_d      = wr_q;
    count_d   = count_q + STORE_SEQ_W'(store_i);
    current_d = epoch_o;

    if (count_load_i) begin
      pending_d = '0;
      count_d   = target_i.store_seq;
      current_d = target_i.epoch;
    end

    if (table_write) begin
      pending_d[wr_q] = 1'b1;
      wr_d            = wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      wr_q      <= '0;
      count_q   <= '0;
      current_q <= '0;
    end else begin
      pending_q <= pending_d;
      wr_q      <= wr_d;
      count_q   <= count_d;
      current_q <= current_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_write) begin
      start_q[wr_q] <= '{seq: boundary_i.store_seq, epoch: boundary_i.epoch};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(start_table_no_overflow,
              table_write |-> (count_load_i || !pending_q[wr_q] || match[wr_q]), clk_i, rst_ni)

  // A boundary must reach the buffer no later than the first store of its
  // epoch, or that store would keep the older tag.
  assign lead = boundary_i.store_seq - count_q;

  `KUN_ASSERT(boundary_not_late, (boundary_i.valid && !count_load_i) |-> !lead[STORE_SEQ_W-1],
              clk_i, rst_ni)

  `KUN_COVER(empty_epoch_start, $countones(match) > 1, clk_i, rst_ni)

endmodule
