// =============================================================================
// kun_rollback_seq_retry.sv
// Error classes, retry counter and progress count
// =============================================================================

module kun_rollback_seq_retry
  import kun_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  kun_cfg_t                        cfg_i,
    input  kun_err_t      [NUM_ERR_SRC-2:0] err_i,
    input  kun_verified_t                   verified_i,
    input  logic                            rolling_back_i,
    input  logic                            entry_i,
    input  logic                            detect_i,
    input  logic                            detected_i,
    output logic                            mismatch_o,
    output logic                            fatal_lockstep_o,
    output logic                            fatal_any_o,
    output logic                            retry_spent_o
);

  `include "kun_assert.svh"

  localparam int unsigned RETRY_W = 8;

  // ---------------------------------------------------------------------------
  // Error classes
  // ---------------------------------------------------------------------------

  always_comb begin
    mismatch_o       = 1'b0;
    fatal_lockstep_o = 1'b0;
    fatal_any_o      = 1'b0;
    for (int src = 0; src < NUM_ERR_SRC - 1; src++) begin
      if (err_i[src].valid) begin
        unique case (err_i[src].cause)
          ERR_REQ_FETCH, ERR_REQ_DATA, ERR_CRC, ERR_WATCHDOG, ERR_REPLAY: mismatch_o = 1'b1;
          ERR_SB_ECC, ERR_UNDO_ECC, ERR_SHADOW_ECC, ERR_BUS_WRITE, ERR_RETRY_LIMIT:
          fatal_lockstep_o = 1'b1;
          ERR_SELFTEST, ERR_ACK_TIMEOUT: fatal_any_o = 1'b1;
          default: begin
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retry counter
  // ---------------------------------------------------------------------------

  logic [RETRY_W-1:0] retry_d;
  logic [RETRY_W-1:0] retry_q;
  logic [        1:0] progress_d;
  logic [        1:0] progress_q;
  logic               progress_count;
  logic               progress_clear;

  assign retry_spent_o = (retry_q >= cfg_i.retry_limit);

  // Progress past the restore point
  assign progress_count = verified_i.valid && (!rolling_back_i || detected_i) &&
                          (progress_q != 2'd2);
  assign progress_clear = progress_count && (progress_q == 2'd1);

  // The counter is cleared once an epoch opened after the forced
  // post-rollback epoch verifies, which is the second verify after it.
  // Verifies count up to the cycle after detection. One in that cycle
  // clears the count made before the new rollback, which then stands at 1.
  always_comb begin
    retry_d    = retry_q;
    progress_d = progress_q;
    if (entry_i) begin
      retry_d    = '0;
      progress_d = '0;
    end

    if (progress_clear) begin
      retry_d = detected_i ? RETRY_W'(1) : '0;
    end
    if (progress_count) begin
      progress_d = progress_q + 2'd1;
    end
    if (detected_i) begin
      progress_d = '0;
    end

    if (detect_i) begin
      retry_d = (progress_clear ? '0 : retry_q) + RETRY_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q    <= '0;
      progress_q <= '0;
    end else begin
      retry_q    <= retry_d;
      progress_q <= progress_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(retry_below_limit, detect_i |-> !retry_spent_o, clk_i, rst_ni)

  // A verify that clears the count in the detection cycle or the cycle after it leaves it at 1
  `KUN_ASSERT(retry_steps, (retry_q != $past(retry_q)) |-> ((retry_q == '0) || ((retry_q == $past
                           (retry_q)
                           + RETRY_W'(1)) && detected_i) || ((retry_q == RETRY_W'(1)) && $past
                           (progress_clear && (detect_i || detected_i)))), clk_i, rst_ni)
  `KUN_ASSERT(no_detect_at_entry, !(entry_i && (detect_i || detected_i)), clk_i, rst_ni)

endmodule
