// =============================================================================
// kun_ckpt_restore.sv
// Restore source selection and two-entry walk
// =============================================================================

module kun_ckpt_restore
  import kun_pkg::*;
  import kun_ckpt_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    parameter int unsigned SHADOW_CSRS = NUM_CSR,
    localparam int unsigned SHADOW_ENTRIES = NUM_INT + NUM_FP + SHADOW_CSRS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [SLOT_IDX_W-1:0] head_i,
    input kun_epoch_t epoch_i,
    input logic [SLOTS-1:0][SHADOW_ENTRIES-1:0] dirty_i,
    input logic [SLOTS-1:0][SHADOW_ENTRIES-1:0] lane_i,
    input logic ready_i,
    output logic [SLOTS-1:0][NUM_LANES-1:0] rd_req_o,
    output logic [SLOTS-1:0][NUM_LANES-1:0][SHADOW_IDX_W-1:0] rd_addr_o,
    input logic [SLOTS-1:0][NUM_LANES-1:0][ECC_CODE_W-1:0] rd_data_i,
    output logic [NUM_LANES-1:0][SHADOW_IDX_W-1:0] shadow_rd_idx_o,
    input logic [NUM_LANES-1:0][ECC_CODE_W-1:0] shadow_rd_code_i,
    input logic [XLEN-1:0] instret_i,
    input logic [XLEN-1:0] mcycle_i,
    output kun_rest_wr_lanes_t rest_wr_o,
    output logic busy_o,
    output logic done_o,
    output kun_err_t err_o,
    output logic corrected_o
);

  `include "kun_assert.svh"

  localparam logic [SHADOW_IDX_W-1:0] LAST_ENTRY = SHADOW_IDX_W'(SHADOW_ENTRIES - 1);

  // Shadow entries of CSR list entries 1 (minstret) and 2 (mcycle)
  localparam logic [SHADOW_IDX_W-1:0] MINSTRET_ENTRY = SHADOW_IDX_W'(SHADOW_CSR_BASE + 1);
  localparam logic [SHADOW_IDX_W-1:0] MCYCLE_ENTRY = SHADOW_IDX_W'(SHADOW_CSR_BASE + 2);

  // Source of one entry: an undo RAM (slot and lane) or the shadow
  typedef struct packed {
    logic                  undo;
    logic [SLOT_IDX_W-1:0] slot;
    logic                  lane;
  } source_t;

  kun_ckpt_walk_state_e                                 state_q;
  kun_ckpt_walk_state_e                                 state_d;

  // ---------------------------------------------------------------------------
  // Source selection, stage 1: dirty bits in age order
  // ---------------------------------------------------------------------------

  // Column k of an entry holds slot head + k, so the oldest unverified slot
  // with the entry saved is the lowest set column.

  logic                 [SHADOW_ENTRIES-1:0][SLOTS-1:0] aged_dirty_q;
  logic                 [SHADOW_ENTRIES-1:0][SLOTS-1:0] aged_lane_q;
  logic                 [    SLOT_IDX_W-1:0]            head_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      head_q <= head_i;
      for (int entry = 0; entry < SHADOW_ENTRIES; entry++) begin
        for (int age = 0; age < SLOTS; age++) begin
          aged_dirty_q[entry][age] <= dirty_i[SLOT_IDX_W'(head_i+SLOT_IDX_W'(age))][entry];
          aged_lane_q[entry][age]  <= lane_i[SLOT_IDX_W'(head_i+SLOT_IDX_W'(age))][entry];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source selection, stage 2: oldest saved copy
  // ---------------------------------------------------------------------------

  source_t [SHADOW_ENTRIES-1:0] selected;

  always_comb begin
    for (int entry = 0; entry < SHADOW_ENTRIES; entry++) begin
      selected[entry] = '0;
      for (int age = SLOTS - 1; age >= 0; age--) begin
        if (aged_dirty_q[entry][age]) begin
          selected[entry].undo = 1'b1;
          selected[entry].slot = SLOT_IDX_W'(head_q + SLOT_IDX_W'(age));
          selected[entry].lane = aged_lane_q[entry][age];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  // Sources shift down by one or two entries per cycle, so the two entries
  // at the cursor are always in positions 0 and 1. A pair in one RAM issues
  // only the first entry.

  source_t [SHADOW_ENTRIES-1:0] source_q;
  source_t [SHADOW_ENTRIES-1:0] source_d;
  logic    [  SHADOW_IDX_W-1:0] cursor_q;
  logic    [  SHADOW_IDX_W-1:0] cursor_d;
  logic                         second_valid;
  logic                         conflict;
  logic    [     NUM_LANES-1:0] issue;
  logic                         issue_last;

  assign second_valid = cursor_q < LAST_ENTRY;
  assign conflict = source_q[0].undo & source_q[1].undo &
      (source_q[0].slot == source_q[1].slot) & (source_q[0].lane == source_q[1].lane);

  assign issue[0] = state_q == WALK_RUN;
  assign issue[1] = (state_q == WALK_RUN) & second_valid & ~conflict;
  assign issue_last = issue[0] & (issue[1] ? (cursor_q + 1'b1 == LAST_ENTRY) :
      (cursor_q == LAST_ENTRY));

  always_comb begin
    state_d  = state_q;
    cursor_d = cursor_q;
    source_d = source_q;

    unique case (state_q)
      WALK_IDLE: begin
        if (start_i) begin
          state_d = WALK_SELECT;
        end
      end
      WALK_SELECT: begin
        state_d  = WALK_WAIT;
        cursor_d = '0;
        source_d = selected;
      end
      WALK_WAIT: begin
        if (ready_i) begin
          state_d = WALK_RUN;
        end
      end
      WALK_RUN: begin
        if (issue[1]) begin
          cursor_d = cursor_q + SHADOW_IDX_W'(2);
          source_d = {source_t'('0), source_t'('0), source_q[SHADOW_ENTRIES-1:2]};
        end else begin
          cursor_d = cursor_q + 1'b1;
          source_d = {source_t'('0), source_q[SHADOW_ENTRIES-1:1]};
        end
        if (issue_last) begin
          state_d  = WALK_IDLE;
          cursor_d = '0;
        end
      end
      default: state_d = WALK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= WALK_IDLE;
      cursor_q <= '0;
    end else begin
      state_q  <= state_d;
      cursor_q <= cursor_d;
    end
  end

  always_ff @(posedge clk_i) begin
    source_q <= source_d;
  end

  // RAM and shadow reads
  always_comb begin
    rd_req_o  = '0;
    rd_addr_o = '0;
    for (int port = 0; port < NUM_LANES; port++) begin
      if (issue[port] && source_q[port].undo) begin
        rd_req_o[source_q[port].slot][source_q[port].lane]  = 1'b1;
        rd_addr_o[source_q[port].slot][source_q[port].lane] = cursor_q + SHADOW_IDX_W'(port);
      end
    end
  end

  assign shadow_rd_idx_o[0] = cursor_q;
  assign shadow_rd_idx_o[1] = second_valid ? cursor_q + 1'b1 : cursor_q;

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    valid;
    logic [SHADOW_IDX_W-1:0] idx;
    source_t                 source;
  } read_t;

  read_t          [NUM_LANES-1:0] read_q;
  kun_ckpt_word_t [NUM_LANES-1:0] word_q;
  logic                           read_last_q;
  logic                           word_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      word_q      <= '0;
      read_last_q <= 1'b0;
      word_last_q <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_LANES; port++) begin
        read_q[port].valid <= issue[port];
        read_q[port].idx <= cursor_q + SHADOW_IDX_W'(port);
        read_q[port].source <= source_q[port];

        word_q[port].valid <= read_q[port].valid;
        word_q[port].idx <= read_q[port].idx;
        word_q[port].undo <= read_q[port].source.undo;
        word_q[port].code   <= read_q[port].source.undo ?
            rd_data_i[read_q[port].source.slot][read_q[port].source.lane] :
            shadow_rd_code_i[port];
      end
      read_last_q <= issue_last;
      word_last_q <= read_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Decode and write out
  // ---------------------------------------------------------------------------

  kun_rest_wr_lanes_t                           rest_wr_q;
  logic                                         done_q;
  kun_err_t                                     err_q;
  logic               [NUM_LANES-1:0][XLEN-1:0] data;
  logic               [NUM_LANES-1:0]           double_err;
  logic               [NUM_LANES-1:0]           single_err;
  logic                                         corrected_q;

  logic               [NUM_LANES-1:0]           mirrored;
  logic               [NUM_LANES-1:0]           checked;

  // The counter mirrors replace the saved minstret and mcycle, so the words
  // read for those two entries are neither checked nor sent.
  for (genvar port = 0; port < NUM_LANES; port++) begin : g_decode
    kun_secded72_dec u_dec (
        .code_i      (word_q[port].code),
        .data_o      (data[port]),
        .code_o      (),
        .single_err_o(single_err[port]),
        .double_err_o(double_err[port])
    );

    assign mirrored[port] = (word_q[port].idx == MINSTRET_ENTRY) ||
        (word_q[port].idx == MCYCLE_ENTRY);
    assign checked[port] = word_q[port].valid && !mirrored[port];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_wr_q   <= '0;
      done_q      <= 1'b0;
      err_q       <= '0;
      corrected_q <= 1'b0;
    end else begin
      corrected_q <= |(single_err & checked);
      // An uncorrectable word is reported and never written to a core
      for (int port = 0; port < NUM_LANES; port++) begin
        rest_wr_q[port].valid <= word_q[port].valid && !(checked[port] && double_err[port]);
        rest_wr_q[port].idx   <= word_q[port].idx;
        if (word_q[port].idx == MINSTRET_ENTRY) begin
          rest_wr_q[port].data <= instret_i;
        end else if (word_q[port].idx == MCYCLE_ENTRY) begin
          rest_wr_q[port].data <= mcycle_i;
        end else begin
          rest_wr_q[port].data <= data[port];
        end
      end
      done_q <= word_last_q;

      err_q  <= '0;
      for (int port = NUM_LANES - 1; port >= 0; port--) begin
        if (checked[port] && double_err[port]) begin
          err_q.valid <= 1'b1;
          err_q.cause <= word_q[port].undo ? ERR_UNDO_ECC : ERR_SHADOW_ECC;
          err_q.field <= FLD_NONE;
          err_q.epoch <= epoch_i;
          err_q.addr  <= PADDR_W'(word_q[port].idx);
        end
      end
    end
  end

  assign rest_wr_o = rest_wr_q;
  assign done_o = done_q;
  assign err_o = err_q;
  assign busy_o = (state_q != WALK_IDLE) | read_q[0].valid | word_q[0].valid | rest_wr_q[0].valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(start_only_when_idle, start_i |-> (state_q == WALK_IDLE), clk_i, rst_ni)

  `KUN_ASSERT(cursor_in_range, (state_q == WALK_RUN) |-> (cursor_q <= LAST_ENTRY), clk_i, rst_ni)

  `KUN_ASSERT(one_read_per_ram, !(issue[1] && conflict), clk_i, rst_ni)

  `KUN_COVER(pair_in_one_ram, (state_q == WALK_RUN) && conflict, clk_i, rst_ni)

  assign corrected_o = corrected_q;

endmodule
