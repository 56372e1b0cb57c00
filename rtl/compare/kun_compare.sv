// =============================================================================
// kun_compare.sv
// Field-wise request comparison and self-test
// =============================================================================

module kun_compare
  import kun_pkg::*;
  import kun_compare_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  kun_mode_e                     mode_i,
    input  logic                          flush_i,
    input  logic                          count_load_i,
    input  kun_target_t                   target_i,
    input  logic                          lead_dreq_valid_i,
    input  kun_dreq_t                     lead_dreq_i,
    input  logic                          lead_dreq_device_i,
    input  logic                          trail_dreq_valid_i,
    input  kun_dreq_t                     trail_dreq_i,
    input  logic                          lead_freq_valid_i,
    input  kun_freq_t                     lead_freq_i,
    input  logic                          trail_freq_valid_i,
    input  kun_freq_t                     trail_freq_i,
    input  logic                          selftest_start_i,
    output logic                          selftest_busy_o,
    output logic                          selftest_fail_o,
    output logic        [STORE_SEQ_W-1:0] store_seq_o,
    output logic                          drain_ok_o,
    output kun_err_t                      err_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Compared vector
  // ---------------------------------------------------------------------------

  localparam int unsigned VEC_W = $bits(kun_compare_vec_t);
  localparam int unsigned BIT_IDX_W = $clog2(VEC_W);
  localparam int unsigned STEP_W = BIT_IDX_W + 2;
  localparam int unsigned NUM_FIELDS = 12;

  // ---------------------------------------------------------------------------
  // Stage 0: input capture, self-test patterns on idle cycles
  // ---------------------------------------------------------------------------

  logic                             lockstep;
  logic                             traffic;
  logic                             test_active_q;
  logic             [   STEP_W-1:0] test_step_q;
  logic                             test_inject;
  logic             [    VEC_W-1:0] test_lead;
  logic             [    VEC_W-1:0] test_trail;
  logic                             test_expect_diff;
  logic             [BIT_IDX_W-1:0] test_bit;
  logic                             test_last_step;

  kun_compare_vec_t                 lead_vec;
  kun_compare_vec_t                 trail_vec;
  kun_compare_vec_t                 lead_q;
  kun_compare_vec_t                 trail_q;
  logic                             lead_device_q;
  logic                             stage0_valid_q;
  logic                             stage0_test_q;
  logic                             stage0_expect_q;

  assign lockstep = (mode_i != MODE_SPLIT);
  assign traffic     = lead_dreq_valid_i || trail_dreq_valid_i || lead_freq_valid_i ||
                       trail_freq_valid_i;
  assign test_inject = test_active_q && !traffic;

  // Steps 0 and 1 compare equal all-zero and all-one words. Step 2 + 2b + d
  // sets bit b on the leading side (d = 0) or the trailing side (d = 1).
  assign test_bit = BIT_IDX_W'((test_step_q - STEP_W'(2)) >> 1);
  assign test_last_step = (test_step_q == STEP_W'(2 * VEC_W + 1));

  always_comb begin
    test_lead        = '0;
    test_trail       = '0;
    test_expect_diff = 1'b0;
    if (test_step_q == STEP_W'(1)) begin
      test_lead  = '1;
      test_trail = '1;
    end else if (test_step_q >= STEP_W'(2)) begin
      test_expect_diff = 1'b1;
      if (test_step_q[0]) begin
        test_trail[test_bit] = 1'b1;
      end else begin
        test_lead[test_bit] = 1'b1;
      end
    end
  end

  always_comb begin
    lead_vec.dreq_valid  = lead_dreq_valid_i;
    lead_vec.dreq        = lead_dreq_i;
    lead_vec.freq_valid  = lead_freq_valid_i;
    lead_vec.freq        = lead_freq_i;
    trail_vec.dreq_valid = trail_dreq_valid_i;
    trail_vec.dreq       = trail_dreq_i;
    trail_vec.freq_valid = trail_freq_valid_i;
    trail_vec.freq       = trail_freq_i;
    if (test_inject) begin
      lead_vec  = kun_compare_vec_t'(test_lead);
      trail_vec = kun_compare_vec_t'(test_trail);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q          <= '0;
      trail_q         <= '0;
      lead_device_q   <= 1'b0;
      stage0_valid_q  <= 1'b0;
      stage0_test_q   <= 1'b0;
      stage0_expect_q <= 1'b0;
    end else begin
      lead_q          <= lead_vec;
      trail_q         <= trail_vec;
      lead_device_q   <= lead_dreq_device_i;
      stage0_valid_q  <= (!flush_i && lockstep && traffic) || test_inject;
      stage0_test_q   <= test_inject;
      stage0_expect_q <= test_expect_diff;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: field differences
  // ---------------------------------------------------------------------------

  kun_compare_field_diff_t               raw_diff;
  kun_compare_field_diff_t               diff_q;
  logic                                  stage1_valid_q;
  logic                                  stage1_test_q;
  logic                                  stage1_expect_q;
  logic                                  both_dreq_q;
  logic                                  both_freq_q;
  logic                                  store_q;
  logic                                  drain_q;
  logic                    [PADDR_W-1:0] dreq_addr_q;
  logic                    [PADDR_W-1:0] freq_addr_q;

  always_comb begin
    raw_diff.dreq_valid = lead_q.dreq_valid ^ trail_q.dreq_valid;
    raw_diff.op = |(lead_q.dreq.op ^ trail_q.dreq.op);
    raw_diff.id = |(lead_q.dreq.id ^ trail_q.dreq.id);
    raw_diff.addr = |(lead_q.dreq.addr ^ trail_q.dreq.addr);
    raw_diff.size = |(lead_q.dreq.size ^ trail_q.dreq.size);
    raw_diff.data = |(lead_q.dreq.data ^ trail_q.dreq.data);
    raw_diff.amo = |(lead_q.dreq.amo ^ trail_q.dreq.amo);
    raw_diff.order      = |({lead_q.dreq.aq, lead_q.dreq.rl, lead_q.dreq.pred, lead_q.dreq.succ} ^
                            {trail_q.dreq.aq, trail_q.dreq.rl, trail_q.dreq.pred, trail_q.dreq.succ});
    raw_diff.pc = |(lead_q.dreq.pc ^ trail_q.dreq.pc);
    raw_diff.freq_valid = lead_q.freq_valid ^ trail_q.freq_valid;
    raw_diff.freq_id = |(lead_q.freq.id ^ trail_q.freq.id);
    raw_diff.freq_addr = |(lead_q.freq.addr ^ trail_q.freq.addr);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q          <= '0;
      stage1_valid_q  <= 1'b0;
      stage1_test_q   <= 1'b0;
      stage1_expect_q <= 1'b0;
      both_dreq_q     <= 1'b0;
      both_freq_q     <= 1'b0;
      store_q         <= 1'b0;
      drain_q         <= 1'b0;
      dreq_addr_q     <= '0;
      freq_addr_q     <= '0;
    end else begin
      diff_q <= raw_diff;
      stage1_valid_q <= stage0_valid_q && (!flush_i || stage0_test_q);
      stage1_test_q <= stage0_test_q;
      stage1_expect_q <= stage0_expect_q;
      both_dreq_q <= lead_q.dreq_valid && trail_q.dreq_valid;
      both_freq_q <= lead_q.freq_valid && trail_q.freq_valid;
      store_q <= (lead_q.dreq.op == DOP_STORE);
      drain_q <= (lead_q.dreq.op != DOP_STORE) && ((lead_q.dreq.op != DOP_LOAD) || lead_device_q);
      // Both log addresses are kept, because the cause is known only in the
      // verdict stage. Each comes from the leading side when it is valid.
      dreq_addr_q <= lead_q.dreq_valid ? lead_q.dreq.addr : trail_q.dreq.addr;
      freq_addr_q <= lead_q.freq_valid ? lead_q.freq.addr : trail_q.freq.addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: verdicts
  // ---------------------------------------------------------------------------

  logic       [NUM_FIELDS-1:0] counted;
  logic                        test_fail_now;
  logic                        test_fail_q;
  logic                        traffic_diff;
  logic                        dreq_equal;
  logic                        test_diff;
  logic                        fetch_only;
  kun_field_e                  first_field;

  // Payload fields count only when both sides present a request, while the
  // self-test counts every bit.
  always_comb begin
    counted = diff_q;
    if (!stage1_test_q) begin
      counted[NUM_FIELDS-2:3] &= {8{both_dreq_q}};
      counted[1:0] &= {2{both_freq_q}};
    end
  end

  // A flush drops the verdict of its own cycle too, so no traffic verdict,
  // drain-point release or store count leaves the unit after it.
  assign traffic_diff = stage1_valid_q && !stage1_test_q && !flush_i && |counted;
  assign dreq_equal   = stage1_valid_q && !stage1_test_q && !flush_i && both_dreq_q &&
                        !(|counted[NUM_FIELDS-1:3]);
  assign test_diff = |diff_q;

  // A data request compared equal in the same cycle leaves the fetch side
  assign fetch_only = !(|counted[NUM_FIELDS-1:3]);

  always_comb begin
    first_field = FLD_NONE;
    unique casez (counted)
      12'b1???_????_????: first_field = FLD_VALID;
      12'b01??_????_????: first_field = FLD_OP;
      12'b001?_????_????: first_field = FLD_ID;
      12'b0001_????_????: first_field = FLD_ADDR;
      12'b0000_1???_????: first_field = FLD_SIZE;
      12'b0000_01??_????: first_field = FLD_DATA;
      12'b0000_001?_????: first_field = FLD_AMO;
      12'b0000_0001_????: first_field = FLD_ORDER;
      12'b0000_0000_1???: first_field = FLD_PC;
      12'b0000_0000_01??: first_field = FLD_FETCH_VLD;
      12'b0000_0000_001?: first_field = FLD_FETCH_ID;
      12'b0000_0000_0001: first_field = FLD_FETCH_ADR;
      default:            first_field = FLD_NONE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Store count and drain-point release
  // ---------------------------------------------------------------------------

  logic     [STORE_SEQ_W-1:0] store_seq_q;
  logic                       drain_ok_q;
  kun_err_t                   err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_seq_q <= '0;
      drain_ok_q  <= 1'b0;
      err_q       <= '0;
    end else begin
      if (count_load_i) begin
        store_seq_q <= target_i.store_seq;
      end else if (dreq_equal && store_q) begin
        store_seq_q <= store_seq_q + STORE_SEQ_W'(1);
      end

      drain_ok_q <= dreq_equal && drain_q;
      err_q      <= '0;
      if (traffic_diff) begin
        err_q.valid <= 1'b1;
        err_q.cause <= fetch_only ? ERR_REQ_FETCH : ERR_REQ_DATA;
        err_q.field <= first_field;
        err_q.addr  <= fetch_only ? freq_addr_q : dreq_addr_q;
      end else if (test_fail_now) begin
        err_q.valid <= 1'b1;
        err_q.cause <= ERR_SELFTEST;
        err_q.field <= FLD_NONE;
      end
    end
  end

  assign store_seq_o   = store_seq_q;
  assign drain_ok_o    = drain_ok_q;
  assign err_o         = err_q;

  // ---------------------------------------------------------------------------
  // Self-test sequencing
  // ---------------------------------------------------------------------------

  // The verdict of an injected step arrives two cycles after injection, so
  // the step counter only moves on when a step was actually injected. A flush
  // is left out of the step valids, because it stays high from an escalation
  // until reset and a dropped step would let the self-test end as a pass.
  assign test_fail_now = stage1_valid_q && stage1_test_q && (test_diff != stage1_expect_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_active_q <= 1'b0;
      test_step_q   <= '0;
      test_fail_q   <= 1'b0;
    end else begin
      if (selftest_start_i && !test_active_q) begin
        test_active_q <= 1'b1;
        test_step_q   <= '0;
      end else if (test_inject) begin
        if (test_last_step) begin
          test_active_q <= 1'b0;
        end
        test_step_q <= test_step_q + STEP_W'(1);
      end
      if (test_fail_now) begin
        test_fail_q <= 1'b1;
      end
    end
  end

  assign selftest_busy_o = test_active_q || stage0_test_q || stage1_test_q;
  assign selftest_fail_o = test_fail_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(drain_ok_needs_both, drain_ok_q |-> $past(both_dreq_q), clk_i, rst_ni)
  `KUN_ASSERT(store_count_step, $past(!count_load_i) |-> (store_seq_q - $past(store_seq_q)) <= 1,
              clk_i, rst_ni)
  `KUN_ASSERT(test_step_bounded, test_step_q <= STEP_W'(2 * VEC_W + 2), clk_i, rst_ni)
  `KUN_ASSERT(test_only_when_idle, test_inject |-> !traffic, clk_i, rst_ni)
  `KUN_ASSERT(test_step_checked, stage0_test_q |-> stage0_valid_q ##1 stage1_valid_q, clk_i, rst_ni)

  // Rollback
  `KUN_ASSERT(
      no_verdict_after_flush,
      flush_i |=> (!drain_ok_o && !(err_o.valid && (err_o.cause != ERR_SELFTEST)) && (store_seq_o == $past
      (store_seq_o) || $past(count_load_i))), clk_i, rst_ni)
  `KUN_ASSERT(count_load_exact, count_load_i |=> (store_seq_o == $past(target_i.store_seq)), clk_i,
              rst_ni)

endmodule
