// =============================================================================
// kun_sb_epoch.sv
// Store sequence count and epoch of each new store
// =============================================================================

`include "kun_assert.svh"

module kun_sb_epoch
  import kun_pkg::*;
  import kun_sb_pkg::*;
#(
    parameter int unsigned DEPTH = SB_DEPTH
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Only the start fields of a boundary and of the rollback target are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kun_boundary_t                     boundary_i,
    input  logic                              count_load_i,
    input  kun_target_t                       target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              store_i,
    output logic          [  STORE_SEQ_W-1:0] count_o,
    output kun_epoch_t                        epoch_o,
    output logic                              retag_o,
    output logic                              retag_all_o,
    output logic          [$clog2(DEPTH)-1:0] retag_count_o,
    output kun_epoch_t                        retag_epoch_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned NUM_START = NUM_SLOTS;
  localparam int unsigned START_IDX_W = SLOT_W;

  // ---------------------------------------------------------------------------
  // Start table
  // ---------------------------------------------------------------------------

  // Boundaries are kept in arrival order until the store count reaches their
  // start. Several boundaries can share one start when an epoch holds no
  // store, and the newest of them names the epoch.

  kun_sb_start_t [  NUM_START-1:0] start_q;
  logic          [  NUM_START-1:0] pending_q;
  logic          [  NUM_START-1:0] pending_d;
  logic          [START_IDX_W-1:0] wr_q;
  logic          [START_IDX_W-1:0] wr_d;
  logic          [STORE_SEQ_W-1:0] count_q;
  logic          [STORE_SEQ_W-1:0] count_d;
  logic          [STORE_SEQ_W-1:0] count_next_q;
  logic          [STORE_SEQ_W-1:0] count_next_d;
  kun_epoch_t                      current_q;
  kun_epoch_t                      current_d;
  logic          [  NUM_START-1:0] match;
  logic          [  NUM_START-1:0] newest;
  logic                            bypass;
  logic                            late;
  logic                            table_write;
  kun_epoch_t                      table_epoch;
  logic          [STORE_SEQ_W-1:0] lead;
  logic          [STORE_SEQ_W-1:0] lag;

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

  // A boundary that starts at the current count is taken in its own cycle. One
  // that starts below it is late, because stores of its epoch arrived first.
  assign lead   = boundary_i.store_seq - count_q;
  assign lag    = count_q - boundary_i.store_seq;
  assign bypass = boundary_i.valid && (boundary_i.store_seq == count_q);
  assign late   = boundary_i.valid && !count_load_i && lead[STORE_SEQ_W-1];

  always_comb begin
    if (bypass || late) begin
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

  assign table_write = boundary_i.valid && (count_load_i || !(bypass || late));

  // The count and its successor are both kept, so a store only selects
  // between them and the increment runs off the ready path.
  always_comb begin
    pending_d    = pending_q & ~match;
    wr_d         = wr_q;
    count_d      = store_i ? count_next_q : count_q;
    count_next_d = store_i ? count_next_q + 1'b1 : count_next_q;
    current_d    = epoch_o;

    if (count_load_i) begin
      pending_d    = '0;
      count_d      = target_i.store_seq;
      count_next_d = target_i.store_seq + 1'b1;
      current_d    = target_i.epoch;
    end

    if (table_write) begin
      pending_d[wr_q] = 1'b1;
      wr_d            = wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      wr_q         <= '0;
      count_q      <= '0;
      count_next_q <= STORE_SEQ_W'(1);
      current_q    <= '0;
    end else begin
      pending_q    <= pending_d;
      wr_q         <= wr_d;
      count_q      <= count_d;
      count_next_q <= count_next_d;
      current_q    <= current_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_write) begin
      start_q[wr_q] <= '{seq: boundary_i.store_seq, epoch: boundary_i.epoch};
    end
  end

  assign count_o = count_q;

  // ---------------------------------------------------------------------------
  // Late boundaries
  // ---------------------------------------------------------------------------

  // The stores already taken from a late boundary's start on are the youngest
  // entries, as many as the count is ahead of the start. They are retagged in
  // the next cycle, which is early enough because their epoch cannot verify
  // before it has been closed by a later boundary.

  logic                   retag_q;
  logic                   retag_all_q;
  logic       [IDX_W-1:0] retag_count_q;
  kun_epoch_t             retag_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retag_q <= 1'b0;
    end else begin
      retag_q <= late;
    end
  end

  always_ff @(posedge clk_i) begin
    retag_all_q   <= |lag[STORE_SEQ_W-1:IDX_W];
    retag_count_q <= lag[IDX_W-1:0];
    retag_epoch_q <= boundary_i.epoch;
  end

  assign retag_o       = retag_q;
  assign retag_all_o   = retag_all_q;
  assign retag_count_o = retag_count_q;
  assign retag_epoch_o = retag_epoch_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(start_table_no_overflow,
              table_write |-> (count_load_i || !pending_q[wr_q] || match[wr_q]), clk_i, rst_ni)

  `KUN_ASSERT(late_boundary_no_pending, late |-> (pending_q == '0), clk_i, rst_ni)

  `KUN_COVER(empty_epoch_start, $countones(match) > 1, clk_i, rst_ni)

  `KUN_COVER(late_boundary, late, clk_i, rst_ni)

endmodule
