// =============================================================================
// kun_ingress_format.sv
// Retirement record capture and formatting
// =============================================================================

module kun_ingress_format
  import kun_pkg::*;
#(
    parameter int unsigned SHADOW_CSRS = NUM_CSR
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  kun_cfg_t          cfg_i,
    input  kun_retire_lanes_t retire_i,
    output kun_rec_lanes_t    rec_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------

  kun_retire_lanes_t capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        capture_q[lane]       <= retire_i[lane];
        capture_q[lane].valid <= enable_i && retire_i[lane].valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow index and device range
  // ---------------------------------------------------------------------------

  kun_rec_lanes_t                 format_d;
  logic           [NUM_LANES-1:0] device_hit;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_device
    kun_bus_dev_match u_device (
        .enable_i(cfg_i.dev_enable),
        .base_i  (cfg_i.dev_base),
        .limit_i (cfg_i.dev_limit),
        .addr_i  (capture_q[lane].wdata[PADDR_W-1:0]),
        .hit_o   (device_hit[lane])
    );
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      format_d[lane].valid      = capture_q[lane].valid;
      format_d[lane].last       = capture_q[lane].last;
      format_d[lane].store      = capture_q[lane].store;
      format_d[lane].device     = capture_q[lane].store && device_hit[lane];
      format_d[lane].pc         = capture_q[lane].pc;
      format_d[lane].next_pc    = capture_q[lane].next_pc;
      format_d[lane].insn       = capture_q[lane].insn;
      format_d[lane].dest       = capture_q[lane].dest;
      format_d[lane].dest_idx   = capture_q[lane].dest_idx;
      format_d[lane].wdata      = capture_q[lane].wdata;
      format_d[lane].trap       = capture_q[lane].trap;
      format_d[lane].cause      = capture_q[lane].cause;
      format_d[lane].shadow_hit = 1'b0;
      format_d[lane].shadow_idx = '0;

      unique case (capture_q[lane].dest)
        DEST_INT: begin
          format_d[lane].shadow_hit = (capture_q[lane].dest_idx[4:0] != 5'd0);
          format_d[lane].shadow_idx = SHADOW_IDX_W'(capture_q[lane].dest_idx[4:0] - 5'd1);
        end
        DEST_FP: begin
          format_d[lane].shadow_hit = 1'b1;
          format_d[lane].shadow_idx = SHADOW_IDX_W'(SHADOW_FP_BASE) +
                                      SHADOW_IDX_W'(capture_q[lane].dest_idx[4:0]);
        end
        DEST_CSR: begin
          for (int entry = 0; entry < SHADOW_CSRS; entry++) begin
            if (capture_q[lane].dest_idx == CSR_LIST[entry]) begin
              format_d[lane].shadow_hit = 1'b1;
              format_d[lane].shadow_idx = SHADOW_IDX_W'(SHADOW_CSR_BASE + entry);
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Formatted records
  // ---------------------------------------------------------------------------

  kun_rec_lanes_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
    end else begin
      rec_q <= format_d;
    end
  end

  assign rec_o = rec_q;

  `KUN_ASSERT(lane1_needs_lane0, rec_q[1].valid |-> rec_q[0].valid, clk_i, rst_ni)

endmodule
