// =============================================================================
// kun_undo_pair_tb.sv
// Shadow and checkpoint joined as at the top level
// =============================================================================

module kun_undo_pair_tb
  import kun_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kun_mode_e                         mode_i,
    input  logic            [       XLEN-1:0] entry_pc_i,
    input  logic                              entry_i,
    input  kun_rec_lanes_t                    rec_i,
    input  kun_epoch_t      [  NUM_LANES-1:0] rec_epoch_i,
    input  logic                              lead_run_i,
    input  kun_boundary_t                     boundary_i,
    input  kun_sig_result_t                   sig_result_i,
    input  logic            [STORE_SEQ_W-1:0] store_seq_i,
    input  logic                              freeze_i,
    input  logic                              wake_warn_i,
    input  logic                              wake_all_i,
    input  logic                              restore_start_i,
    input  logic                              pc_load_i,
    output logic                              slot_ready_o,
    output logic            [       SLOT_W:0] used_o,
    output kun_verified_t                     verified_o,
    output kun_target_t                       target_o,
    output kun_epoch_t                        open_epoch_o,
    output logic                              restore_done_o,
    output logic            [       XLEN-1:0] pc_o,
    output kun_err_t                          shadow_err_o,
    output kun_err_t                          ckpt_err_o
);

  kun_cfg_t                                             cfg;
  kun_undo_wr_lanes_t                                   undo_wr;
  kun_rest_wr_lanes_t                                   rest_wr;
  logic               [NUM_LANES-1:0][SHADOW_IDX_W-1:0] rd_idx;
  logic               [NUM_LANES-1:0][  ECC_CODE_W-1:0] rd_code;

  always_comb begin
    cfg               = '0;
    cfg.mode_req      = mode_i;
    cfg.lock_entry_pc = entry_pc_i;
  end

  kun_shadow u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mode_i     (mode_i),
      .rec_i      (rec_i),
      .rec_epoch_i(rec_epoch_i),
      .undo_wr_o  (undo_wr),
      .rd_idx_i   (rd_idx),
      .rd_code_o  (rd_code),
      .wr_i       (rest_wr),
      .init_i     (entry_i),
      .entry_pc_i (entry_pc_i),
      .pc_load_i  (pc_load_i),
      .pc_i       (target_o.start_pc),
      .pc_o       (pc_o),
      .err_o      (shadow_err_o)
  );

  kun_checkpoint u_checkpoint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .mode_i          (mode_i),
      .entry_i         (entry_i),
      .boundary_i      (boundary_i),
      .rec_i           (rec_i),
      .rec_epoch_i     (rec_epoch_i),
      .lead_run_i      (lead_run_i),
      .undo_wr_i       (undo_wr),
      .sig_result_i    (sig_result_i),
      .store_seq_i     (store_seq_i),
      .taken_seq_i     (store_seq_i),
      .freeze_i        (freeze_i),
      .wake_warn_i     (wake_warn_i),
      .wake_all_i      (wake_all_i),
      .slot_ready_o    (slot_ready_o),
      .mode_switch_o   (),
      .used_o          (used_o),
      .verified_o      (verified_o),
      .all_verified_o  (),
      .target_o        (target_o),
      .open_epoch_o    (open_epoch_o),
      .restore_start_i (restore_start_i),
      .restore_done_o  (restore_done_o),
      .shadow_rd_idx_o (rd_idx),
      .shadow_rd_code_i(rd_code),
      .rest_wr_o       (rest_wr),
      .bank_pwr_o      (),
      .err_o           (ckpt_err_o)
  );

endmodule
