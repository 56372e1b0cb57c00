// =============================================================================
// kun_fifo.sv
// Flop FIFO with valid and ready on both sides
// =============================================================================

`include "kun_assert.svh"

module kun_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  logic [          WIDTH-1:0] push_data_i,
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output logic [          WIDTH-1:0] pop_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o,
    output logic                       empty_o,
    output logic                       full_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [  DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [  PTR_W-1:0]            wr_ptr_q;
  logic [  PTR_W-1:0]            wr_ptr_d;
  logic [  PTR_W-1:0]            rd_ptr_q;
  logic [  PTR_W-1:0]            rd_ptr_d;
  logic [COUNT_W-1:0]            count_q;
  logic [COUNT_W-1:0]            count_d;
  logic                          push_ready_q;
  logic                          push_ready_d;
  logic                          push;
  logic                          pop;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  // Ready is a flop that is low in reset, so no push is taken before the
  // FIFO is out of reset.
  assign push_ready_o = push_ready_q;
  assign pop_valid_o  = count_q != '0;
  assign pop_data_o   = mem_q[rd_ptr_q];
  assign count_o      = count_q;
  assign empty_o      = count_q == '0;
  assign full_o       = count_q == FULL_COUNT;

  assign push         = push_valid_i & push_ready_q;
  assign pop          = pop_valid_o & pop_ready_i;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------

  // A flush empties the FIFO and discards a push taken in the same cycle.
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;

    if (push) begin
      wr_ptr_d = (wr_ptr_q == LAST) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LAST) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end

    push_ready_d = count_d != FULL_COUNT;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      push_ready_q <= 1'b0;
    end else begin
      wr_ptr_q     <= wr_ptr_d;
      rd_ptr_q     <= rd_ptr_d;
      count_q      <= count_d;
      push_ready_q <= push_ready_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(depth_nonzero, DEPTH >= 1)

  `KUN_ASSERT(no_push_when_full, push |-> !full_o, clk_i, rst_ni)

  `KUN_ASSERT(no_pop_when_empty, pop |-> !empty_o, clk_i, rst_ni)

  // Range checks that the widths do not already guarantee
  if (DEPTH + 1 != 2 ** COUNT_W) begin : g_count_check
    `KUN_ASSERT(count_bounded, count_q <= FULL_COUNT, clk_i, rst_ni)
  end

  if (DEPTH != 2 ** PTR_W) begin : g_ptr_check
    `KUN_ASSERT(pointers_in_range, (wr_ptr_q <= LAST) && (rd_ptr_q <= LAST), clk_i, rst_ni)
  end

  `KUN_ASSERT(ready_only_when_not_full, push_ready_o |-> !full_o, clk_i, rst_ni)

  `KUN_ASSERT(pop_data_held, (pop_valid_o && !pop_ready_i && !flush_i) |=> $stable(pop_data_o),
              clk_i, rst_ni)

  `KUN_COVER(filled, full_o, clk_i, rst_ni)

  `KUN_COVER(flushed_with_data, flush_i && !empty_o, clk_i, rst_ni)

endmodule
