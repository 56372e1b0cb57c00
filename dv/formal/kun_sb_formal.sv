// =============================================================================
// kun_sb_formal.sv
// Store-gate proof harness at four entries
// =============================================================================

module kun_sb_formal
  import kun_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input kun_cfg_t      cfg_i,
    input logic          st_valid_i,
    input kun_dreq_t     st_req_i,
    input logic          st_device_i,
    input logic          ld_valid_i,
    input kun_dreq_t     ld_req_i,
    input logic          bus_ld_ready_i,
    input kun_ld_rsp_t   bus_ld_rsp_i,
    input logic          wr_burst_ready_i,
    input logic          wr_beat_ready_i,
    input kun_wr_done_t  wr_done_i,
    input kun_boundary_t boundary_i,
    input kun_verified_t verified_i,
    input logic          squash_i,
    input logic          flush_i,
    input logic          count_load_i,
    input kun_target_t   target_i,
    input kun_sb_wait_t  wait_i
);

  // Reset in the first cycle, then free inputs
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  kun_store_buffer #(
      .DEPTH(4)
  ) u_store_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .mode_i          (MODE_DETECT),
      .st_valid_i      (st_valid_i),
      .st_ready_o      (),
      .st_req_i        (st_req_i),
      .st_device_i     (st_device_i),
      .ld_valid_i      (ld_valid_i),
      .ld_ready_o      (),
      .ld_req_i        (ld_req_i),
      .ld_rsp_o        (),
      .bus_ld_valid_o  (),
      .bus_ld_ready_i  (bus_ld_ready_i),
      .bus_ld_req_o    (),
      .bus_ld_rsp_i    (bus_ld_rsp_i),
      .wr_burst_valid_o(),
      .wr_burst_ready_i(wr_burst_ready_i),
      .wr_burst_o      (),
      .wr_beat_valid_o (),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (),
      .wr_done_i       (wr_done_i),
      .boundary_i      (boundary_i),
      .verified_i      (verified_i),
      .squash_i        (squash_i),
      .flush_i         (flush_i),
      .count_load_i    (count_load_i),
      .target_i        (target_i),
      .wait_i          (wait_i),
      .wait_clear_o    (),
      .used_o          (),
      .taken_seq_o     (),
      .empty_o         (),
      .err_o           (),
      .ecc_corrected_o ()
  );

endmodule
