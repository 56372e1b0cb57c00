// =============================================================================
// kun_bus_split.sv
// Split-mode data request ordering for one set
// =============================================================================

module kun_bus_split
  import kun_pkg::*;
  import kun_bus_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            enable_i,
    input  logic          [NUM_DEV_RANGES-1:0]              dev_enable_i,
    input  logic          [NUM_DEV_RANGES-1:0][PADDR_W-1:0] dev_base_i,
    input  logic          [NUM_DEV_RANGES-1:0][PADDR_W-1:0] dev_limit_i,
    input  logic                                            dreq_valid_i,
    output logic                                            dreq_ready_o,
    input  kun_dreq_t                                       dreq_i,
    // Loads
    output logic                                            ld_valid_o,
    input  logic                                            ld_ready_i,
    output kun_ld_req_t                                     ld_o,
    output logic                                            ld_device_o,
    // Stores
    output logic                                            st_valid_o,
    input  logic                                            st_ready_i,
    output kun_wr_burst_t                                   st_burst_o,
    output kun_wr_beat_t                                    st_beat_o,
    // Atomics
    output logic                                            at_valid_o,
    input  logic                                            at_ready_i,
    output kun_chk_req_t                                    at_req_o,
    output logic          [     DATA_ID_W-1:0]              at_id_o,
    // Fences
    output logic                                            fence_valid_o,
    input  logic                                            fence_ready_i,
    output logic          [     DATA_ID_W-1:0]              fence_id_o,
    // Ordering state
    output logic          [       PADDR_W-1:0]              query_addr_o,
    input  logic                                            word_hazard_i,
    input  logic                                            read_hazard_i,
    input  logic                                            writes_done_i,
    input  logic                                            reads_done_i,
    input  logic                                            atomic_busy_i,
    output logic                                            rd_pending_o,
    output logic                                            wr_pending_o
);

  `include "kun_assert.svh"

  localparam int unsigned QUEUE_DEPTH = 2;

  logic                                       queue_valid;
  logic                                       queue_pop;
  // Ordering bits, the successor set and PC are not needed by the bus:
  // every atomic is ordered against all older writes.
  /* verilator lint_off UNUSEDSIGNAL */
  kun_dreq_t                                  queue_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic                                       queue_empty;
  logic                                       queue_full;
  logic                                       queue_ready;
  logic                                       device_hit;

  logic                                       stage_valid_q;
  kun_bus_stage_t                             stage_q;
  logic                                       stage_fire;
  logic                                       is_load;
  logic                                       is_store;
  logic                                       is_atomic;
  logic                                       is_fence;
  logic                                       load_clear;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------

  // The queue's ready is a flop, which keeps the hazard checks below off the
  // path to the core's ready.
  assign dreq_ready_o = enable_i && queue_ready;

  kun_fifo #(
      .WIDTH($bits(kun_dreq_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(dreq_valid_i && enable_i),
      .push_ready_o(queue_ready),
      .push_data_i (dreq_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_data),
      .count_o     (queue_count),
      .empty_o     (queue_empty),
      .full_o      (queue_full)
  );

  kun_bus_dev_match u_dev_match (
      .enable_i(dev_enable_i),
      .base_i  (dev_base_i),
      .limit_i (dev_limit_i),
      .addr_i  (queue_data.addr),
      .hit_o   (device_hit)
  );

  assign queue_pop = queue_valid && (!stage_valid_q || stage_fire);

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (queue_pop) begin
      stage_valid_q <= 1'b1;
    end else if (stage_fire) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      stage_q.op           <= queue_data.op;
      stage_q.id           <= queue_data.id;
      stage_q.addr         <= queue_data.addr;
      stage_q.size         <= queue_data.size;
      stage_q.data         <= queue_data.data;
      stage_q.amo          <= queue_data.amo;
      stage_q.device       <= device_hit;
      stage_q.fence_writes <= (queue_data.op == DOP_FENCE_I) || queue_data.pred.w;
      stage_q.lane_data    <= queue_data.data << {queue_data.addr[2:0], 3'b000};
      stage_q.lane_strb    <= size_strb(queue_data.addr[2:0], queue_data.size);
    end
  end

  assign is_load = stage_q.op == DOP_LOAD;
  assign is_store = stage_q.op == DOP_STORE;
  assign is_atomic = (stage_q.op == DOP_AMO) || (stage_q.op == DOP_LR) || (stage_q.op == DOP_SC);
  assign is_fence = (stage_q.op == DOP_FENCE) || (stage_q.op == DOP_FENCE_I);

  // A device load waits for every older write, a normal load only for older
  // writes to its own 8-byte word. A store waits for older loads of its word
  // to return, so it can never change the value an older load reads.
  assign query_addr_o = stage_q.addr;
  assign load_clear = stage_q.device ? writes_done_i : !word_hazard_i;

  // Nothing passes an atomic in progress. A FENCE without pred.w orders no
  // older write, so it is answered without waiting for older accesses.
  always_comb begin
    ld_valid_o    = 1'b0;
    st_valid_o    = 1'b0;
    at_valid_o    = 1'b0;
    fence_valid_o = 1'b0;
    if (stage_valid_q && !atomic_busy_i) begin
      ld_valid_o    = is_load && load_clear;
      st_valid_o    = is_store && !read_hazard_i;
      at_valid_o    = is_atomic && writes_done_i;
      fence_valid_o = is_fence && (!stage_q.fence_writes || (writes_done_i && reads_done_i));
    end
  end

  assign stage_fire = (ld_valid_o && ld_ready_i) || (st_valid_o && st_ready_i) ||
      (at_valid_o && at_ready_i) || (fence_valid_o && fence_ready_i);

  // ---------------------------------------------------------------------------
  // Request payloads
  // ---------------------------------------------------------------------------

  assign ld_o = '{id: stage_q.id, addr: stage_q.addr, size: stage_q.size};
  assign ld_device_o = stage_q.device;

  always_comb begin
    st_burst_o          = '0;
    st_burst_o.addr     = stage_q.addr;
    st_burst_o.beats_m1 = '0;
    st_burst_o.size     = stage_q.size;
    st_burst_o.device   = stage_q.device;
    st_beat_o.data      = stage_q.lane_data;
    st_beat_o.strb      = stage_q.lane_strb;
    st_beat_o.last      = 1'b1;
  end

  always_comb begin
    at_req_o      = '0;
    at_req_o.addr = stage_q.addr;
    at_req_o.size = stage_q.size;
    at_req_o.data = stage_q.data;
    at_req_o.amo  = stage_q.amo;
    unique case (stage_q.op)
      DOP_LR:  at_req_o.op = CHK_LR;
      DOP_SC:  at_req_o.op = CHK_SC;
      default: at_req_o.op = CHK_AMO;
    endcase
  end

  assign at_id_o = stage_q.id;
  assign fence_id_o = stage_q.id;

  // ---------------------------------------------------------------------------
  // Pending work for the idle flags
  // ---------------------------------------------------------------------------

  // Queued requests are not decoded, so any of them counts as both
  assign rd_pending_o = !queue_empty || (stage_valid_q && (is_load || is_atomic));
  assign wr_pending_o = !queue_empty || (stage_valid_q && (is_store || is_atomic));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(one_route, $onehot0({ld_valid_o, st_valid_o, at_valid_o, fence_valid_o}), clk_i,
              rst_ni)

  `KUN_ASSERT(stage_held, (stage_valid_q && !stage_fire) |=> (stage_valid_q && $stable(stage_q)),
              clk_i, rst_ni)

  `KUN_ASSERT(no_request_outside_split, !enable_i |-> !(dreq_valid_i && dreq_ready_o), clk_i,
              rst_ni)

  `KUN_ASSERT(queue_bounded, 32'(queue_count) <= QUEUE_DEPTH, clk_i, rst_ni)

  `KUN_COVER(load_held_by_store, stage_valid_q && is_load && !stage_q.device && word_hazard_i,
             clk_i, rst_ni)

  `KUN_COVER(queue_filled, queue_full, clk_i, rst_ni)

endmodule
