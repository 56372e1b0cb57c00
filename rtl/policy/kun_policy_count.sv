// =============================================================================
// kun_policy_count.sv
// Policy stage 1: absolute counts and lane flags
// =============================================================================

`include "kun_assert.svh"

module kun_policy_count
  import kun_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          count_load_i,
    input  kun_target_t                                   target_i,
    input  kun_rec_lanes_t                                rec_i,
    output kun_rec_lanes_t                                rec_o,
    output logic           [NUM_LANES:0][  RET_CNT_W-1:0] count_o,
    output logic           [NUM_LANES:0][STORE_SEQ_W-1:0] store_seq_o,
    output logic           [   XLEN-1:0]                  start_pc_o,
    output logic                                          at_end_o,
    output logic                                          load_o,
    output kun_epoch_t                                    load_epoch_o
);

  // Positions in a cycle: 0 ahead of lane 0, 1 after lane 0, 2 after lane 1
  localparam int unsigned NUM_POS = NUM_LANES + 1;
  localparam int unsigned HALF = RET_CNT_W / 2;

  // ---------------------------------------------------------------------------
  // Running counts
  // ---------------------------------------------------------------------------

  logic [  RET_CNT_W-1:0]                  retired_q;
  logic                                    retired_ones_q;
  logic [STORE_SEQ_W-1:0]                  stored_q;
  logic                                    at_end_q;
  logic [       XLEN-1:0]                  last_pc_q;

  logic [  RET_CNT_W-1:0]                  retired_base;
  logic                                    retired_ones;
  logic [    NUM_POS-1:1]                  retired_carry;
  logic [STORE_SEQ_W-1:0]                  stored_base;
  logic                                    at_end_base;
  logic [       XLEN-1:0]                  last_pc_base;

  logic [  NUM_LANES-1:0]                  retire;
  logic [  NUM_LANES-1:0]                  store;

  logic [    NUM_POS-1:0][  RET_CNT_W-1:0] count_d;
  logic [    NUM_POS-1:0][STORE_SEQ_W-1:0] store_seq_d;
  logic                                    at_end_d;
  logic [       XLEN-1:0]                  last_pc_d;

  // A count load applies to the records of its own cycle and later
  assign retired_base = count_load_i ? target_i.count : retired_q;
  assign stored_base  = count_load_i ? target_i.store_seq : stored_q;
  assign at_end_base  = count_load_i || at_end_q;
  assign last_pc_base = count_load_i ? target_i.start_pc : last_pc_q;

  // Only a record with last set closes an instruction, and a store is
  // counted on its instruction's last record.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      retire[lane] = rec_i[lane].valid && rec_i[lane].last;
      store[lane]  = retire[lane] && rec_i[lane].store;
    end
  end

  // The high half of the retirement count takes its carry from a flag of a
  // low half that is all ones above bit 0, registered with the count or taken
  // from the loaded target, so no carry chain spans the whole count.
  assign retired_ones = count_load_i ? &target_i.count[HALF-1:1] : retired_ones_q;
  assign retired_carry[1] = retired_ones && retired_base[0] && retire[0];
  assign retired_carry[2] = retired_ones &&
      ((retire[0] && retire[1]) || ((retire[0] ^ retire[1]) && retired_base[0]));

  assign count_d = {
    {
      retired_base[RET_CNT_W-1:HALF] + HALF'(retired_carry[2]),
      retired_base[HALF-1:0] + HALF'(retire[0]) + HALF'(retire[1])
    },
    {
      retired_base[RET_CNT_W-1:HALF] + HALF'(retired_carry[1]),
      retired_base[HALF-1:0] + HALF'(retire[0])
    },
    retired_base
  };
  assign store_seq_d = {
    stored_base + STORE_SEQ_W'(store[0]) + STORE_SEQ_W'(store[1]),
    stored_base + STORE_SEQ_W'(store[0]),
    stored_base
  };

  always_comb begin
    at_end_d  = at_end_base;
    last_pc_d = last_pc_base;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (rec_i[lane].valid) begin
        at_end_d = rec_i[lane].last;
      end
      if (retire[lane]) begin
        last_pc_d = rec_i[lane].next_pc;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q      <= '0;
      retired_ones_q <= 1'b0;
      stored_q       <= '0;
      at_end_q       <= 1'b1;
      last_pc_q      <= '0;
    end else begin
      retired_q      <= count_d[NUM_POS-1];
      retired_ones_q <= &count_d[NUM_POS-1][HALF-1:1];
      stored_q       <= store_seq_d[NUM_POS-1];
      at_end_q       <= at_end_d;
      last_pc_q      <= last_pc_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------

  kun_rec_lanes_t                                stage_rec_q;
  logic           [NUM_POS-1:0][  RET_CNT_W-1:0] stage_count_q;
  logic           [NUM_POS-1:0][STORE_SEQ_W-1:0] stage_store_seq_q;
  logic           [   XLEN-1:0]                  stage_start_pc_q;
  logic                                          stage_at_end_q;
  logic                                          stage_load_q;
  kun_epoch_t                                    stage_load_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_rec_q        <= '0;
      stage_count_q      <= '0;
      stage_store_seq_q  <= '0;
      stage_start_pc_q   <= '0;
      stage_at_end_q     <= 1'b1;
      stage_load_q       <= 1'b0;
      stage_load_epoch_q <= '0;
    end else begin
      stage_rec_q        <= rec_i;
      stage_count_q      <= count_d;
      stage_store_seq_q  <= store_seq_d;
      stage_start_pc_q   <= last_pc_base;
      stage_at_end_q     <= at_end_base;
      stage_load_q       <= count_load_i;
      stage_load_epoch_q <= target_i.epoch;
    end
  end

  assign rec_o        = stage_rec_q;
  assign count_o      = stage_count_q;
  assign store_seq_o  = stage_store_seq_q;
  assign start_pc_o   = stage_start_pc_q;
  assign at_end_o     = stage_at_end_q;
  assign load_o       = stage_load_q;
  assign load_epoch_o = stage_load_epoch_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(lane1_follows_lane0, rec_i[1].valid |-> rec_i[0].valid, clk_i, rst_ni)
  `KUN_ASSERT(ones_flag_tracks_count, retired_ones_q == (&retired_q[HALF-1:1]), clk_i, rst_ni)

endmodule
