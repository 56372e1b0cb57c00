// =============================================================================
// kun_carry_formal.sv
// Split-carry counters against their whole sums
// =============================================================================

module kun_carry_formal
  import kun_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           entry_i,
    input kun_rec_lanes_t                 rec_i,
    input kun_epoch_t     [NUM_LANES-1:0] rec_epoch_i,
    input logic                           lead_run_i,
    input logic                           save_i,
    input kun_epoch_t                     save_epoch_i,
    input logic                           restore_i,
    input logic           [   SLOT_W-1:0] target_i,
    input logic                           mcycle_sent_i,
    input logic           [     XLEN-1:0] mcycle_sent_value_i,
    input logic                           flush_i,
    input logic                           count_load_i,
    input kun_target_t                    sig_target_i,
    input kun_boundary_t                  boundary_i
);

  localparam int unsigned HALF = XLEN / 2;
  localparam int unsigned COUNT_HALF = RET_CNT_W / 2;

  // ---------------------------------------------------------------------------
  // Designs
  // ---------------------------------------------------------------------------

  kun_ckpt_mirror u_mirror (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .entry_i            (entry_i),
      .rec_i              (rec_i),
      .rec_epoch_i        (rec_epoch_i),
      .lead_run_i         (lead_run_i),
      .save_i             (save_i),
      .save_epoch_i       (save_epoch_i),
      .restore_i          (restore_i),
      .target_i           (target_i),
      .mcycle_sent_i      (mcycle_sent_i),
      .mcycle_sent_value_i(mcycle_sent_value_i),
      .instret_o          (),
      .mcycle_o           ()
  );

  kun_sig_engine u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .count_load_i (count_load_i),
      .target_i     (sig_target_i),
      .rec_i        (rec_i),
      .boundary_i   (boundary_i),
      .count_o      (),
      .open_epoch_o (),
      .close_valid_o(),
      .close_epoch_o(),
      .close_crc_o  ()
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A wrap of the low half takes 2^32 cycles, which no simulation reaches, so
  // the registered flags are proved here for every state.
  always_comb begin
    if (rst_ni) begin
      instret_flag : assert (u_mirror.instret_low_ones_q == (&u_mirror.instret_q[HALF-1:1]));
      instret_step : assert (u_mirror.instret_step_q <= 2'd2);
      instret_whole :
      assert (u_mirror.instret_count == u_mirror.instret_q + XLEN'(u_mirror.instret_step_q));
      free_flag : assert (u_mirror.free_low_ones_q == (&u_mirror.free_q[HALF-1:0]));
      free_whole : assert (u_mirror.free_count == u_mirror.free_q + XLEN'(u_mirror.free_run_q));
      mcycle_flag : assert (u_mirror.mcycle_low_ones_q == (&u_mirror.mcycle_q[HALF-1:0]));
      mcycle_whole :
      assert (u_mirror.mcycle_count == u_mirror.mcycle_q + XLEN'(u_mirror.mcycle_step_q));
      sent_flag : assert (u_mirror.sent_low_ones_q == (&u_mirror.sent_q[HALF-1:0]));
      sent_whole : assert (u_mirror.mcycle_o == u_mirror.sent_q + XLEN'(u_mirror.sent_step_q));
      restore_flag :
      assert (u_mirror.restore_instret_ones_q == (&u_mirror.restore_instret_q[HALF-1:1]));
      restore_step : assert (u_mirror.restore_instret_step_q <= 2'd2);
      restore_whole :
      assert (u_mirror.restore_instret ==
          u_mirror.restore_instret_q + XLEN'(u_mirror.restore_instret_step_q));
      save_step : assert (u_mirror.save_instret_step_q <= 2'd2);
      count_flag : assert (u_engine.count_low_ones_q == (&u_engine.count_q[COUNT_HALF-1:1]));
      count_whole :
      assert (u_engine.count_after1 == u_engine.count_q + RET_CNT_W'(u_engine.count_step));
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    always_comb begin
      if (rst_ni) begin
        slot_step : assert (u_mirror.slot_instret_step_q[slot] <= 2'd2);
      end
    end
  end

endmodule
