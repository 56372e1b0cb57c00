// =============================================================================
// kun_rollback_seq.sv
// Start-up, mode entry and rollback sequencing
// =============================================================================

module kun_rollback_seq
  import kun_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  kun_cfg_t                             cfg_i,
    input  logic                                 start_i,
    input  kun_err_t           [NUM_ERR_SRC-2:0] err_i,
    output kun_mode_e                            mode_o,
    output logic               [     SKEW_W-1:0] skew_o,
    output logic                                 mode_busy_o,
    output kun_restore_t       [  NUM_CORES-1:0] core_restore_o,
    input  logic               [  NUM_CORES-1:0] core_halt_ack_i,
    input  logic               [  NUM_CORES-1:0] core_inv_ack_i,
    input  logic               [  NUM_CORES-1:0] bus_rd_idle_i,
    input  logic               [  NUM_CORES-1:0] bus_wr_idle_i,
    input  logic                                 sb_empty_i,
    input  logic                                 all_verified_i,
    input  logic                                 io_idle_i,
    input  kun_target_t                          target_i,
    input  logic               [       XLEN-1:0] shadow_pc_i,
    input  kun_rest_wr_lanes_t                   rest_wr_i,
    input  logic                                 restore_done_i,
    output logic                                 restore_start_o,
    output logic                                 shadow_init_o,
    output logic                                 freeze_o,
    output logic                                 squash_o,
    output logic                                 flush_o,
    output logic                                 quiesce_o,
    output logic                                 policy_stop_o,
    output logic                                 resumed_o,
    output logic                                 wake_all_o,
    output logic                                 count_load_o,
    output logic                                 epoch_entry_o,
    output logic                                 escalate_o,
    output kun_err_t                             err_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SEQ_RESET_HALT = 2'd0,
    SEQ_WAIT_ACK   = 2'd1,
    SEQ_LOAD_PC    = 2'd2,
    SEQ_RUN        = 2'd3
  } seq_state_e;

  seq_state_e                 state_d;
  seq_state_e                 state_q;
  logic       [   SKEW_W-1:0] skew_d;
  logic       [   SKEW_W-1:0] skew_q;
  logic       [NUM_CORES-1:0] halt_d;
  logic       [NUM_CORES-1:0] halt_q;
  logic                       pc_load_d;
  logic                       pc_load_q;

  // ---------------------------------------------------------------------------
  // Split start
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d   = state_q;
    skew_d    = skew_q;
    halt_d    = halt_q;
    pc_load_d = 1'b0;

    unique case (state_q)
      SEQ_RESET_HALT: begin
        if (start_i && (cfg_i.mode_req == MODE_SPLIT)) begin
          skew_d  = cfg_i.skew;
          state_d = SEQ_WAIT_ACK;
        end
      end

      SEQ_WAIT_ACK: begin
        if (&core_halt_ack_i) begin
          pc_load_d = 1'b1;
          state_d   = SEQ_LOAD_PC;
        end
      end

      SEQ_LOAD_PC: begin
        halt_d  = '0;
        state_d = SEQ_RUN;
      end

      SEQ_RUN: begin
      end

      default: state_d = SEQ_RESET_HALT;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SEQ_RESET_HALT;
      skew_q    <= SKEW_W'(2);
      halt_q    <= '1;
      pc_load_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      skew_q    <= skew_d;
      halt_q    <= halt_d;
      pc_load_q <= pc_load_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Restore ports
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_restore_o[core]            = '0;
      core_restore_o[core].halt_req   = halt_q[core];
      core_restore_o[core].halt_drain = 1'b0;
      core_restore_o[core].pc_load    = pc_load_q;
      core_restore_o[core].pc         = cfg_i.split_entry_pc[core];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign mode_o          = MODE_SPLIT;
  assign skew_o          = skew_q;
  assign mode_busy_o     = (state_q == SEQ_WAIT_ACK) || (state_q == SEQ_LOAD_PC);

  // Lockstep entry, rollback and escalation are not built yet: these
  // controls stay idle and the lockstep-side inputs are unused.
  assign restore_start_o = 1'b0;
  assign shadow_init_o   = 1'b0;
  assign freeze_o        = 1'b0;
  assign squash_o        = 1'b0;
  assign flush_o         = 1'b0;
  assign quiesce_o       = 1'b0;
  assign policy_stop_o   = 1'b0;
  assign resumed_o       = 1'b0;
  assign wake_all_o      = 1'b0;
  assign count_load_o    = 1'b0;
  assign epoch_entry_o   = 1'b0;
  assign escalate_o      = 1'b0;
  assign err_o           = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lockstep;
  assign unused_lockstep = ^{err_i, core_inv_ack_i, bus_rd_idle_i, bus_wr_idle_i, sb_empty_i,
                             all_verified_i, io_idle_i, target_i, shadow_pc_i, rest_wr_i,
                             restore_done_i, cfg_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(pc_load_only_when_halted, pc_load_q |-> (&core_halt_ack_i && &halt_q), clk_i, rst_ni)
  `KUN_ASSERT(release_after_pc_load, $fell(halt_q[0]) |-> $past(pc_load_q), clk_i, rst_ni)

endmodule
