// =============================================================================
// kun_policy_distance.sv
// Adaptive checkpoint distance and threshold registers
// =============================================================================

`include "kun_assert.svh"

module kun_policy_distance
  import kun_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kun_cfg_t                          cfg_i,
    input  logic     [         SLOT_W:0]      cb_used_i,
    input  logic     [       SB_IDX_W:0]      sb_used_i,
    input  logic                              placed_i,
    input  logic                              count_load_i,
    input  logic                              reopen_i,
    input  logic                              resumed_i,
    output logic     [        CNT_W-1:0]      distance_o,
    output logic     [      NUM_LANES:0][5:0] store_left_o,
    output logic     [CYCLE_LIMIT_W-1:0]      age_load_o
);

  localparam int unsigned THRESH_W = 6;

  // ---------------------------------------------------------------------------
  // Configuration stage
  // ---------------------------------------------------------------------------

  // DIST_MAX below DIST_MIN is read as DIST_MAX equal to DIST_MIN, so the
  // larger of the two sets the top distance and its half. A distance of 0
  // needs no repair, because a boundary also needs a non-empty epoch and 0
  // then behaves as 1.

  logic [        CNT_W-1:0]               dist_min_q;
  logic [        CNT_W-1:0]               dist_top_q;
  logic [        CNT_W-1:0]               dist_half_q;
  logic [        CNT_W-1:0]               dist_floor_q;
  logic [         SLOT_W:0]               cb_mark_q;
  logic [       SB_IDX_W:0]               sb_mark_q;
  logic [      NUM_LANES:0][THRESH_W-1:0] store_left_q;
  logic [CYCLE_LIMIT_W-1:0]               age_load_q;

  logic [        CNT_W-1:0]               dist_top;
  logic [        CNT_W-1:0]               dist_max_half;
  logic                                   max_above_min;
  logic                                   half_above_min;
  logic [     THRESH_W-1:0]               store_thresh;
  logic [      NUM_LANES:0][THRESH_W-1:0] store_left;

  assign max_above_min  = cfg_i.dist_max >= cfg_i.dist_min;
  assign dist_max_half  = cfg_i.dist_max >> 1;
  assign half_above_min = dist_max_half >= cfg_i.dist_min;
  assign dist_top       = max_above_min ? cfg_i.dist_max : cfg_i.dist_min;

  // A store threshold of 0 is read as 1
  assign store_thresh   = (cfg_i.store_thresh == '0) ? THRESH_W'(1) : cfg_i.store_thresh;

  always_comb begin
    for (int used = 0; used <= NUM_LANES; used++) begin
      store_left[used] = (store_thresh > THRESH_W'(used)) ? store_thresh - THRESH_W'(used) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_min_q   <= '0;
      dist_top_q   <= '0;
      dist_half_q  <= '0;
      dist_floor_q <= '0;
      cb_mark_q    <= '0;
      sb_mark_q    <= '0;
      store_left_q <= '0;
      age_load_q   <= '0;
    end else begin
      dist_min_q   <= cfg_i.dist_min;
      dist_top_q   <= dist_top;
      dist_half_q  <= dist_top >> 1;
      dist_floor_q <= half_above_min ? dist_max_half : cfg_i.dist_min;
      cb_mark_q    <= cfg_i.cb_util_mark;
      sb_mark_q    <= cfg_i.sb_util_mark;
      store_left_q <= store_left;
      age_load_q   <= (cfg_i.store_age_limit == '0) ? '0 : cfg_i.store_age_limit - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Checkpoints since the last rollback
  // ---------------------------------------------------------------------------

  // Rollback-history scheme of Checkpoint Allocation and Release, section 4
  // (Checkpoint Allocation), with its CPsSinceRbck counter and its two marks.
  // The count is kept as count + 1 and count + 2, so the mark compares for
  // the next boundary come from flops and the decision only picks a result.
  // MARK2 below MARK1 is read as MARK2 equal to MARK1.
  //
  // The epoch a count load reopens is the first checkpoint, so the count is
  // 1 after it. Its flags are set to count 1 in the count load's own cycle,
  // because the reopen takes D in the next one. A resume clears the count
  // after the decision of its own cycle, so the forced post-rollback
  // boundary is the first checkpoint after a rollback.

  logic [CNT_W-1:0] since_plus1_q;
  logic [CNT_W-1:0] since_plus2_q;
  logic [CNT_W-1:0] since_plus1_d;
  logic [CNT_W-1:0] since_plus2_d;
  logic             half_q;
  logic             top_q;
  logic             half_d;
  logic             top_d;

  logic [CNT_W-1:0] stay_plus1;
  logic [CNT_W-1:0] stay_plus2;
  logic             stay_half;
  logic             stay_top;
  logic [CNT_W-1:0] step_plus1;
  logic [CNT_W-1:0] step_plus2;
  logic             step_half;
  logic             step_top;

  function automatic logic [CNT_W-1:0] saturating_inc(input logic [CNT_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic reaches_mark1(input logic [CNT_W-1:0] value,
                                         input logic [CNT_W-1:0] mark1);
    return value >= mark1;
  endfunction

  function automatic logic reaches_mark2(
      input logic [CNT_W-1:0] value, input logic [CNT_W-1:0] mark1, input logic [CNT_W-1:0] mark2);
    return (value >= mark1) && (value >= mark2);
  endfunction

  // Both outcomes of the boundary decision are formed from flops and early
  // pulses, so placed_i, which arrives late, only selects one of them.
  always_comb begin
    stay_plus1 = since_plus1_q;
    stay_plus2 = since_plus2_q;
    stay_half  = reaches_mark1(since_plus1_q, cfg_i.mark1);
    stay_top   = reaches_mark2(since_plus1_q, cfg_i.mark1, cfg_i.mark2);
    step_plus1 = since_plus2_q;
    step_plus2 = saturating_inc(since_plus2_q);
    step_half  = reaches_mark1(since_plus2_q, cfg_i.mark1);
    step_top   = reaches_mark2(since_plus2_q, cfg_i.mark1, cfg_i.mark2);

    if (reopen_i) begin
      stay_plus1 = CNT_W'(2);
      stay_plus2 = CNT_W'(3);
      stay_half  = reaches_mark1(CNT_W'(2), cfg_i.mark1);
      stay_top   = reaches_mark2(CNT_W'(2), cfg_i.mark1, cfg_i.mark2);
    end

    if (resumed_i) begin
      stay_plus1 = CNT_W'(1);
      stay_plus2 = CNT_W'(2);
      stay_half  = reaches_mark1(CNT_W'(1), cfg_i.mark1);
      stay_top   = reaches_mark2(CNT_W'(1), cfg_i.mark1, cfg_i.mark2);
      step_plus1 = stay_plus1;
      step_plus2 = stay_plus2;
      step_half  = stay_half;
      step_top   = stay_top;
    end

    if (count_load_i) begin
      stay_half = reaches_mark1(CNT_W'(1), cfg_i.mark1);
      stay_top  = reaches_mark2(CNT_W'(1), cfg_i.mark1, cfg_i.mark2);
      step_half = stay_half;
      step_top  = stay_top;
    end
  end

  assign since_plus1_d = placed_i ? step_plus1 : stay_plus1;
  assign since_plus2_d = placed_i ? step_plus2 : stay_plus2;
  assign half_d        = placed_i ? step_half : stay_half;
  assign top_d         = placed_i ? step_top : stay_top;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_plus1_q <= CNT_W'(1);
      since_plus2_q <= CNT_W'(2);
      half_q        <= 1'b0;
      top_q         <= 1'b0;
    end else begin
      since_plus1_q <= since_plus1_d;
      since_plus2_q <= since_plus2_d;
      half_q        <= half_d;
      top_q         <= top_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Distance for the next epoch
  // ---------------------------------------------------------------------------

  logic busy;

  // Both buffers above their marks raise the low distance to half the top
  assign busy = (cb_used_i >= cb_mark_q) && (sb_used_i >= sb_mark_q);

  always_comb begin
    if (top_q) begin
      distance_o = dist_top_q;
    end else if (half_q) begin
      distance_o = dist_half_q;
    end else if (busy) begin
      distance_o = dist_floor_q;
    end else begin
      distance_o = dist_min_q;
    end
  end

  assign store_left_o = store_left_q;
  assign age_load_o   = age_load_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(mark2_implies_mark1, top_q |-> half_q, clk_i, rst_ni)
  `KUN_ASSERT(since_steps_by_one, since_plus2_q == saturating_inc(since_plus1_q), clk_i, rst_ni)
  `KUN_ASSERT(no_boundary_at_reopen, reopen_i |-> !placed_i, clk_i, rst_ni)

endmodule
