// =============================================================================
// kun_bus_wtable.sv
// Outstanding plain writes of one data master
// =============================================================================

module kun_bus_wtable
  import kun_pkg::*;
#(
    parameter int unsigned AXI_OUTSTANDING = AXI_MAX_OUTSTAND
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          reserve_i,
    input  logic                                          push_valid_i,
    output logic                                          push_ready_o,
    input  kun_wr_burst_t                                 push_i,
    output logic                                          aw_valid_o,
    input  logic                                          aw_ready_i,
    output kun_wr_burst_t                                 aw_o,
    input  logic                                          pop_i,
    output kun_wr_burst_t                                 head_o,
    // The lookup is by 8-byte word, so the byte offset is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [                  PADDR_W-1:0] query_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          hazard_o,
    output logic          [$clog2(AXI_OUTSTANDING+1)-1:0] count_o,
    output logic                                          empty_o
);

  `include "kun_assert.svh"

  localparam int unsigned DEPTH = AXI_OUTSTANDING;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned OUT_CNT_W = $clog2(DEPTH + 1);
  localparam bit POW2 = DEPTH == 2 ** PTR_W;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  kun_wr_burst_t [    DEPTH-1:0] entry_q;
  logic          [    DEPTH-1:0] valid_q;
  logic          [    DEPTH-1:0] valid_d;
  logic          [    DEPTH-1:0] word_match;
  logic          [    PTR_W-1:0] tail_q;
  logic          [    PTR_W-1:0] issue_q;
  logic          [    PTR_W-1:0] head_q;
  logic          [OUT_CNT_W-1:0] count_q;
  logic          [OUT_CNT_W-1:0] count_d;
  logic          [OUT_CNT_W-1:0] unissued_q;
  logic          [OUT_CNT_W-1:0] unissued_d;
  logic          [OUT_CNT_W-1:0] limit;
  logic                          push;
  logic                          issue;
  logic                          live_q;

  // ---------------------------------------------------------------------------
  // Push, issue and pop
  // ---------------------------------------------------------------------------

  // A write held by the atomic engine takes one of the places
  assign limit = reserve_i ? OUT_CNT_W'(DEPTH - 1) : OUT_CNT_W'(DEPTH);
  // No push is taken before the first cycle after reset
  assign push_ready_o = live_q && (count_q < limit);
  assign push = push_valid_i && push_ready_o;

  assign aw_valid_o = unissued_q != '0;
  assign aw_o = entry_q[issue_q];
  assign issue = aw_valid_o && aw_ready_i;

  assign head_o = entry_q[head_q];

  always_comb begin
    count_d    = count_q;
    unissued_d = unissued_q;
    valid_d    = valid_q;
    if (push) begin
      valid_d[tail_q] = 1'b1;
    end
    if (pop_i) begin
      valid_d[head_q] = 1'b0;
    end
    if (push && !pop_i) begin
      count_d = count_q + 1'b1;
    end else if (!push && pop_i) begin
      count_d = count_q - 1'b1;
    end
    if (push && !issue) begin
      unissued_d = unissued_q + 1'b1;
    end else if (!push && issue) begin
      unissued_d = unissued_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      valid_q    <= '0;
      tail_q     <= '0;
      issue_q    <= '0;
      head_q     <= '0;
      count_q    <= '0;
      unissued_q <= '0;
    end else begin
      live_q     <= 1'b1;
      valid_q    <= valid_d;
      count_q    <= count_d;
      unissued_q <= unissued_d;
      // The pointers wrap after entry DEPTH - 1. At a power-of-two depth the
      // compare is constant false and the plain increment wraps by itself.
      if (push) begin
        tail_q <= (!POW2 && (tail_q == LAST)) ? '0 : tail_q + 1'b1;
      end
      if (issue) begin
        issue_q <= (!POW2 && (issue_q == LAST)) ? '0 : issue_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= (!POW2 && (head_q == LAST)) ? '0 : head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= push_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Same-word lookup
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      word_match[i] = valid_q[i] && (entry_q[i].addr[PADDR_W-1:3] == query_addr_i[PADDR_W-1:3]);
    end
  end

  assign hazard_o = |word_match;
  assign count_o  = count_q;
  assign empty_o  = count_q == '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(count_bounded, count_q <= OUT_CNT_W'(DEPTH), clk_i, rst_ni)

  `KUN_ASSERT(pointers_in_range,
              (32'(tail_q) < DEPTH) && (32'(issue_q) < DEPTH) && (32'(head_q) < DEPTH), clk_i,
              rst_ni)

  `KUN_ASSERT(issued_before_popped, unissued_q <= count_q, clk_i, rst_ni)

  `KUN_ASSERT(no_pop_when_empty, pop_i |-> (count_q != '0), clk_i, rst_ni)

  `KUN_ASSERT(no_pop_before_issue, pop_i |-> (count_q != unissued_q), clk_i, rst_ni)

  `KUN_ASSERT(valid_count, $countones(valid_q) == 32'(count_q), clk_i, rst_ni)

endmodule
