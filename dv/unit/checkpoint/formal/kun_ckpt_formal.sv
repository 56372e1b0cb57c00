// =============================================================================
// kun_ckpt_formal.sv
// Formal harness for the checkpoint stack invariants
// =============================================================================

module kun_ckpt_formal
  import kun_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input kun_cfg_t                                             cfg_i,
    input kun_mode_e                                            mode_i,
    input logic                                                 entry_i,
    input kun_boundary_t                                        boundary_i,
    input kun_undo_wr_lanes_t                                   undo_wr_i,
    input kun_sig_result_t                                      sig_result_i,
    input logic               [STORE_SEQ_W-1:0]                 store_seq_i,
    input logic                                                 freeze_i,
    input logic                                                 wake_warn_i,
    input logic                                                 wake_all_i,
    input logic                                                 restore_start_i,
    input logic               [  NUM_LANES-1:0][ECC_CODE_W-1:0] shadow_rd_code_i
);

  localparam int unsigned SLOTS = 4;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);

  logic                                                 slot_ready;
  logic               [     SLOT_W:0]                   used;
  kun_verified_t                                        verified;
  logic                                                 all_verified;
  kun_target_t                                          target;
  logic                                                 restore_done;
  logic               [NUM_LANES-1:0][SHADOW_IDX_W-1:0] shadow_rd_idx;
  kun_rest_wr_lanes_t                                   rest_wr;
  kun_pwr_e           [    SLOTS-1:0]                   bank_pwr;
  kun_err_t                                             err;

  kun_checkpoint #(
      .SLOTS(SLOTS)
  ) u_checkpoint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .mode_i          (mode_i),
      .entry_i         (entry_i),
      .boundary_i      (boundary_i),
      .undo_wr_i       (undo_wr_i),
      .sig_result_i    (sig_result_i),
      .store_seq_i     (store_seq_i),
      .taken_seq_i     (store_seq_i),
      .freeze_i        (freeze_i),
      .wake_warn_i     (wake_warn_i),
      .wake_all_i      (wake_all_i),
      .slot_ready_o    (slot_ready),
      .used_o          (used),
      .verified_o      (verified),
      .all_verified_o  (all_verified),
      .target_o        (target),
      .restore_start_i (restore_start_i),
      .restore_done_o  (restore_done),
      .shadow_rd_idx_o (shadow_rd_idx),
      .shadow_rd_code_i(shadow_rd_code_i),
      .rest_wr_o       (rest_wr),
      .bank_pwr_o      (bank_pwr),
      .err_o           (err)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // The policy's view: the open epoch, and whether a restore is running

  kun_epoch_t open_epoch_q;
  kun_epoch_t expected_epoch;
  logic       running_q;
  logic       restoring_q;
  logic       first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_epoch_q <= '0;
      running_q    <= 1'b0;
      restoring_q  <= 1'b0;
    end else begin
      if (entry_i) begin
        open_epoch_q <= '0;
        running_q    <= 1'b1;
      end else if (restore_done) begin
        open_epoch_q <= target.epoch;
      end else if (boundary_i.valid) begin
        open_epoch_q <= boundary_i.epoch;
      end
      if (restore_start_i) begin
        restoring_q <= 1'b1;
      end else if (restore_done) begin
        restoring_q <= 1'b0;
      end
    end
  end

  always_comb begin
    expected_epoch.wrap = (open_epoch_q.slot == LAST_SLOT) ? ~open_epoch_q.wrap : open_epoch_q.wrap;
    expected_epoch.slot = (open_epoch_q.slot == LAST_SLOT) ? '0 : open_epoch_q.slot + 1'b1;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!boundary_i.valid ||
              (running_q && !entry_i && !restoring_q && slot_ready &&
               boundary_i.epoch == expected_epoch));
      assume (!restore_start_i || (running_q && !restoring_q && !entry_i));
      assume (!entry_i || !restoring_q);
      assume (undo_wr_i[0].epoch.slot <= LAST_SLOT && undo_wr_i[1].epoch.slot <= LAST_SLOT);
      assume (sig_result_i.epoch.slot <= LAST_SLOT);

      // Reachability of a full buffer that commits
      cover (used == (SLOT_W + 1)'(SLOTS) && verified.valid);
    end
  end

endmodule
