// =============================================================================
// kun_ckpt_banks.sv
// Undo RAM banks, wake queues and bank power
// =============================================================================

module kun_ckpt_banks
  import kun_pkg::*;
#(
    parameter  int unsigned SLOTS       = NUM_SLOTS,
    parameter  int unsigned WAKE_RET    = 4,
    parameter  int unsigned WAKE_OFF    = 8,
    parameter  int unsigned QUEUE_DEPTH = 8,
    parameter  int unsigned CLOSE_HOLD  = 4,
    localparam int unsigned SLOT_IDX_W  = $clog2(SLOTS)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         flush_i,
    input  logic                                                         powered_i,
    input  logic                                                         prewarm_i,
    input  logic     [    SLOTS-1:0]                                     open_i,
    input  logic     [    SLOTS-1:0]                                     closed_i,
    input  logic     [    SLOTS-1:0]                                     next_i,
    input  logic     [    SLOTS-1:0]                                     ahead_i,
    input  logic                                                         wake_warn_i,
    input  logic                                                         wake_all_i,
    input  logic     [NUM_LANES-1:0]                                     wr_valid_i,
    input  logic     [NUM_LANES-1:0][  SLOT_IDX_W-1:0]                   wr_slot_i,
    input  logic     [NUM_LANES-1:0][SHADOW_IDX_W-1:0]                   wr_idx_i,
    input  logic     [NUM_LANES-1:0][  ECC_CODE_W-1:0]                   wr_code_i,
    input  logic     [    SLOTS-1:0][   NUM_LANES-1:0]                   rd_req_i,
    input  logic     [    SLOTS-1:0][   NUM_LANES-1:0][SHADOW_IDX_W-1:0] rd_addr_i,
    output logic     [    SLOTS-1:0][   NUM_LANES-1:0][  ECC_CODE_W-1:0] rd_data_o,
    output kun_pwr_e [    SLOTS-1:0]                                     pwr_o,
    output kun_pwr_e [    SLOTS-1:0]                                     supply_o,
    output logic                                                         idle_o
);

  `include "kun_assert.svh"

  localparam int unsigned RAM_ADDR_W = $clog2(UNDO_WORDS);
  localparam int unsigned HOLD_W = $clog2(CLOSE_HOLD + 1);

  typedef struct packed {
    logic [SLOT_IDX_W-1:0]   slot;
    logic [SHADOW_IDX_W-1:0] idx;
    logic [ECC_CODE_W-1:0]   code;
  } queued_t;

  kun_pwr_e [SLOTS-1:0][NUM_LANES-1:0] ram_pwr;
  kun_pwr_e [SLOTS-1:0][NUM_LANES-1:0] ram_supply;

  // ---------------------------------------------------------------------------
  // Wake queues
  // ---------------------------------------------------------------------------

  // A write goes straight to the write stage when the lane queue is empty and
  // the bank is active. Otherwise it waits in the queue, which keeps the
  // lane's writes in order. The write stage is a register, so the RAM address
  // never waits on the bank-state lookup.

  typedef struct packed {
    logic                    valid;
    logic [SLOTS-1:0]        select;
    logic [SHADOW_IDX_W-1:0] idx;
    logic [ECC_CODE_W-1:0]   code;
  } write_t;

  logic    [NUM_LANES-1:0] direct;
  logic    [NUM_LANES-1:0] push;
  logic    [NUM_LANES-1:0] push_ready;
  logic    [NUM_LANES-1:0] pop;
  logic    [NUM_LANES-1:0] queue_valid;
  logic    [NUM_LANES-1:0] queue_empty;
  queued_t [NUM_LANES-1:0] queue_head;
  queued_t [NUM_LANES-1:0] chosen;
  write_t  [NUM_LANES-1:0] write_q;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_queue

    queued_t entry;

    assign entry.slot = wr_slot_i[lane];
    assign entry.idx = wr_idx_i[lane];
    assign entry.code = wr_code_i[lane];

    assign direct[lane] = wr_valid_i[lane] & queue_empty[lane] &
        (pwr_o[wr_slot_i[lane]] == PWR_ACTIVE);
    assign push[lane] = wr_valid_i[lane] & ~direct[lane];
    assign pop[lane] = queue_valid[lane] & (pwr_o[queue_head[lane].slot] == PWR_ACTIVE);
    assign chosen[lane] = direct[lane] ? entry : queue_head[lane];

    kun_fifo #(
        .WIDTH($bits(queued_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .push_valid_i(push[lane]),
        .push_ready_o(push_ready[lane]),
        .push_data_i (entry),
        .pop_valid_o (queue_valid[lane]),
        .pop_ready_i (pop[lane]),
        .pop_data_o  (queue_head[lane]),
        .count_o     (),
        .empty_o     (queue_empty[lane]),
        .full_o      ()
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q[lane] <= '0;
      end else begin
        write_q[lane].valid <= (direct[lane] | pop[lane]) & ~flush_i;
        write_q[lane].select <= '0;
        write_q[lane].select[chosen[lane].slot] <= 1'b1;
        write_q[lane].idx <= chosen[lane].idx;
        write_q[lane].code <= chosen[lane].code;
      end
    end

  end

  assign idle_o = (&queue_empty) & ~write_q[0].valid & ~write_q[1].valid;

  // ---------------------------------------------------------------------------
  // Power requests
  // ---------------------------------------------------------------------------

  // A bank stays active for CLOSE_HOLD cycles after its slot closes, so undo
  // writes of the closed epoch still in the shadow pipeline land directly. A
  // queued write wakes its bank in any mode, so no write is ever lost, and a
  // write entering the write stage holds its bank active for the next cycle.

  logic     [SLOTS-1:0]             open_q;
  logic     [SLOTS-1:0][HOLD_W-1:0] hold_q;
  logic     [SLOTS-1:0]             pending;
  kun_pwr_e [SLOTS-1:0]             pwr_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      hold_q <= '0;
    end else begin
      open_q <= open_i;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (flush_i) begin
          hold_q[slot] <= '0;
        end else if (open_q[slot] && !open_i[slot]) begin
          hold_q[slot] <= HOLD_W'(CLOSE_HOLD);
        end else if (hold_q[slot] != '0) begin
          hold_q[slot] <= hold_q[slot] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending[slot] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        pending[slot] |= queue_valid[lane] & (queue_head[lane].slot == SLOT_IDX_W'(slot));
        pending[slot] |= direct[lane] & (wr_slot_i[lane] == SLOT_IDX_W'(slot));
      end

      if (pending[slot]) begin
        pwr_req[slot] = PWR_ACTIVE;
      end else if (!powered_i) begin
        if (prewarm_i && next_i[slot]) begin
          pwr_req[slot] = wake_warn_i ? PWR_ACTIVE : PWR_RETENTION;
        end else if (prewarm_i && ahead_i[slot]) begin
          pwr_req[slot] = PWR_RETENTION;
        end else begin
          pwr_req[slot] = PWR_OFF;
        end
      end else if (open_i[slot] || (closed_i[slot] && (open_q[slot] || hold_q[slot] != '0))) begin
        pwr_req[slot] = PWR_ACTIVE;
      end else if (closed_i[slot]) begin
        pwr_req[slot] = wake_all_i ? PWR_ACTIVE : PWR_RETENTION;
      end else if (next_i[slot]) begin
        pwr_req[slot] = wake_warn_i ? PWR_ACTIVE : PWR_RETENTION;
      end else if (ahead_i[slot]) begin
        pwr_req[slot] = PWR_RETENTION;
      end else begin
        pwr_req[slot] = PWR_OFF;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  logic [SLOTS-1:0][NUM_LANES-1:0] access_err;
  logic [SLOTS-1:0][NUM_LANES-1:0] ram_write;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane

      logic                  req;
      logic [RAM_ADDR_W-1:0] addr;

      assign ram_write[slot][lane] = write_q[lane].valid & write_q[lane].select[slot];
      assign req = ram_write[slot][lane] | rd_req_i[slot][lane];
      assign addr = RAM_ADDR_W'(ram_write[slot][lane] ? write_q[lane].idx : rd_addr_i[slot][lane]);

      kun_sram #(
          .WORDS   (UNDO_WORDS),
          .WIDTH   (ECC_CODE_W),
          .WAKE_RET(WAKE_RET),
          .WAKE_OFF(WAKE_OFF)
      ) u_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .pwr_req_i   (pwr_req[slot]),
          .pwr_state_o (ram_pwr[slot][lane]),
          .pwr_supply_o(ram_supply[slot][lane]),
          .req_i       (req),
          .we_i        (ram_write[slot][lane]),
          .addr_i      (addr),
          .wdata_i     (write_q[lane].code),
          .rdata_o     (rd_data_o[slot][lane]),
          .access_err_o(access_err[slot][lane])
      );

    end

    assign pwr_o[slot]    = ram_pwr[slot][0];
    assign supply_o[slot] = ram_supply[slot][0];

    `KUN_ASSERT(lanes_share_power, ram_pwr[slot][0] == ram_pwr[slot][NUM_LANES-1], clk_i, rst_ni)
    `KUN_ASSERT(lanes_share_supply, ram_supply[slot][0] == ram_supply[slot][NUM_LANES-1], clk_i,
                rst_ni)
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(queue_covers_wake, QUEUE_DEPTH >= WAKE_RET + CLOSE_HOLD)

  `KUN_ASSERT(undo_write_never_dropped, (push & ~push_ready) == '0, clk_i, rst_ni)

  `KUN_ASSERT(ram_access_while_active, access_err == '0, clk_i, rst_ni)

  `KUN_ASSERT(read_not_with_write, (rd_req_i & ram_write) == '0, clk_i, rst_ni)

  `KUN_COVER(write_queued, push != '0, clk_i, rst_ni)

  `KUN_COVER(wait_for_wake, push != '0 && pending == '0, clk_i, rst_ni)

endmodule
