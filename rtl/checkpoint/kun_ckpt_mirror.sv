// =============================================================================
// kun_ckpt_mirror.sv
// Counter mirrors of minstret and mcycle
// =============================================================================

module kun_ckpt_mirror
  import kun_pkg::*;
#(
    parameter  int unsigned SLOTS      = NUM_SLOTS,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            entry_i,
    input  kun_rec_lanes_t                  rec_i,
    input  kun_epoch_t     [ NUM_LANES-1:0] rec_epoch_i,
    input  logic                            lead_run_i,
    input  logic                            save_i,
    input  kun_epoch_t                      save_epoch_i,
    input  logic                            restore_i,
    input  logic           [SLOT_IDX_W-1:0] target_i,
    input  logic                            mcycle_sent_i,
    input  logic           [      XLEN-1:0] mcycle_sent_value_i,
    output logic           [      XLEN-1:0] instret_o,
    output logic           [      XLEN-1:0] mcycle_o
);

  `include "kun_assert.svh"

  localparam int unsigned HALF = XLEN / 2;

  // ---------------------------------------------------------------------------
  // Record flags
  // ---------------------------------------------------------------------------

  // A record that writes minstret replaces the count, and its instruction's
  // own increment is skipped even when the CSR record is not the last one.

  logic [NUM_LANES-1:0] csr_write;
  logic [NUM_LANES-1:0] load_instret;
  logic [NUM_LANES-1:0] load_mcycle;
  logic [NUM_LANES-1:0] skip;
  logic [NUM_LANES-1:0] count;
  logic [NUM_LANES-1:0] new_epoch;
  logic                 skip_after0;
  logic                 skip_q;
  logic                 skip_d;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      csr_write[lane]    = rec_i[lane].valid && (rec_i[lane].dest == DEST_CSR);
      load_instret[lane] = csr_write[lane] && (rec_i[lane].dest_idx == CSR_MINSTRET);
      load_mcycle[lane]  = csr_write[lane] && (rec_i[lane].dest_idx == CSR_MCYCLE);
      new_epoch[lane]    = save_i && (rec_epoch_i[lane] == save_epoch_i);
    end

    skip[0]     = skip_q || load_instret[0];
    count[0]    = rec_i[0].valid && rec_i[0].last && !rec_i[0].trap && !skip[0];
    skip_after0 = rec_i[0].valid ? (skip[0] && !rec_i[0].last) : skip_q;
    skip[1]     = skip_after0 || load_instret[1];
    count[1]    = rec_i[1].valid && rec_i[1].last && !rec_i[1].trap && !skip[1];
    skip_d      = rec_i[1].valid ? (skip[1] && !rec_i[1].last) : skip_after0;
  end

  // ---------------------------------------------------------------------------
  // Mirrors
  // ---------------------------------------------------------------------------

  // The free-running count starts with the mcycle mirror when the leading
  // core first runs after lockstep entry, so the entry halt is not counted.
  // A slot keeps mcycle as its offset against it, so a restore moves time on.

  logic [XLEN-1:0] instret_q;
  logic [XLEN-1:0] instret_d;
  logic [     1:0] instret_step_q;
  logic [     1:0] instret_step_d;
  logic [XLEN-1:0] instret_count;
  logic            instret_low_ones_q;
  logic            instret_carry;
  logic [XLEN-1:0] mcycle_q;
  logic [XLEN-1:0] mcycle_d;
  logic            mcycle_step_q;
  logic            mcycle_step_d;
  logic            mcycle_low_ones_q;
  logic [XLEN-1:0] mcycle_count;
  logic [XLEN-1:0] free_q;
  logic            free_run_q;
  logic            free_low_ones_q;
  logic            free_carry;
  logic [XLEN-1:0] free_count;

  logic [XLEN-1:0] instret_lane0;
  logic [     1:0] instret_lane0_step;
  logic [XLEN-1:0] instret_lane1;
  logic [     1:0] instret_lane1_step;
  logic [XLEN-1:0] instret_at_boundary;
  logic [     1:0] instret_boundary_step;
  logic [XLEN-1:0] mcycle_lane0;
  logic [XLEN-1:0] mcycle_lane1;
  logic [XLEN-1:0] mcycle_at_boundary;

  // No count register adds in the cycle that decides its increment. The
  // retirements of a record pair and the halt acknowledge, which arrives late
  // from the core, are registered as a step and added in the next cycle. Each
  // register lags by its step, and the _count signals hold the counts of the
  // current cycle. The free count's step is free_run_q itself.

  // The instret, mcycle and free counts take the carry into their high halves
  // from a registered flag of an all-ones low half, so no carry chain spans a
  // whole count. Mapped as one 64-bit increment, each chain came out as a
  // ripple that missed setup. A step of two carries out of a low half that
  // is all ones above bit 0, so the instret flag leaves bit 0 out.
  assign instret_carry = instret_low_ones_q &&
      (instret_step_q[1] || (instret_step_q[0] && instret_q[0]));
  assign instret_count = {
    instret_q[XLEN-1:HALF] + HALF'(instret_carry), instret_q[HALF-1:0] + HALF'(instret_step_q)
  };
  assign mcycle_count = {
    mcycle_q[XLEN-1:HALF] + HALF'(mcycle_step_q && mcycle_low_ones_q),
    mcycle_q[HALF-1:0] + HALF'(mcycle_step_q)
  };
  assign free_carry = free_run_q && free_low_ones_q;
  assign free_count = {
    free_q[XLEN-1:HALF] + HALF'(free_carry), free_q[HALF-1:0] + HALF'(free_run_q)
  };

  // A lane's instret is a base and the retirements still to add to it
  always_comb begin
    if (load_instret[0]) begin
      instret_lane0      = rec_i[0].wdata;
      instret_lane0_step = '0;
    end else begin
      instret_lane0      = instret_count;
      instret_lane0_step = 2'(count[0]);
    end

    if (load_instret[1]) begin
      instret_lane1      = rec_i[1].wdata;
      instret_lane1_step = '0;
    end else begin
      instret_lane1      = instret_lane0;
      instret_lane1_step = instret_lane0_step + 2'(count[1]);
    end
  end

  assign mcycle_lane0 = load_mcycle[0] ? rec_i[0].wdata : mcycle_count;
  assign mcycle_lane1 = load_mcycle[1] ? rec_i[1].wdata : mcycle_lane0;

  // A boundary takes the lanes of the epoch it closes
  assign instret_at_boundary = new_epoch[0] ? instret_count : new_epoch[1] ? instret_lane0 :
      instret_lane1;
  assign instret_boundary_step = new_epoch[0] ? '0 : new_epoch[1] ? instret_lane0_step :
      instret_lane1_step;
  assign mcycle_at_boundary = new_epoch[0] ? mcycle_count : new_epoch[1] ? mcycle_lane0 :
      mcycle_lane1;

  // ---------------------------------------------------------------------------
  // Restore values
  // ---------------------------------------------------------------------------

  // The target's mcycle offset and the free-running count are added in two
  // halves over two cycles. The walk sends its first write no earlier than
  // the fourth cycle after the start. A slot keeps instret as a base and a
  // step, which are added only on the way to the walk.

  logic [SLOTS-1:0][XLEN-1:0] slot_instret_q;
  logic [SLOTS-1:0][     1:0] slot_instret_step_q;
  logic [SLOTS-1:0][XLEN-1:0] slot_offset_q;

  logic                       restore_q;
  logic [   HALF:0]           restore_low_q;
  logic [ HALF-1:0]           restore_offset_high_q;
  logic [ HALF-1:0]           restore_free_high_q;
  logic [ XLEN-1:0]           restore_instret_q;
  logic [      1:0]           restore_instret_step_q;
  logic                       restore_instret_ones_q;
  logic                       restore_instret_carry;
  logic [ XLEN-1:0]           restore_instret;
  logic [ HALF-1:0]           restore_high;
  logic [ XLEN-1:0]           sent_q;
  logic                       sent_step_q;
  logic                       sent_low_ones_q;

  assign restore_high = restore_offset_high_q + restore_free_high_q + HALF'(restore_low_q[HALF]);

  // The instret base and step are added in halves, the carry taken from a
  // flag of bits [31:1] of the base all set. A step never exceeds 2.
  assign restore_instret_carry = restore_instret_ones_q &&
      (restore_instret_step_q[1] || (restore_instret_step_q[0] && restore_instret_q[0]));
  assign restore_instret = {
    restore_instret_q[XLEN-1:HALF] + HALF'(restore_instret_carry),
    restore_instret_q[HALF-1:0] + HALF'(restore_instret_step_q)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q              <= '0;
      restore_low_q          <= '0;
      restore_offset_high_q  <= '0;
      restore_free_high_q    <= '0;
      restore_instret_q      <= '0;
      restore_instret_step_q <= '0;
      restore_instret_ones_q <= 1'b0;
      instret_o              <= '0;
      sent_q                 <= '0;
      sent_step_q            <= 1'b0;
      sent_low_ones_q        <= 1'b0;
    end else begin
      restore_q <= restore_i;
      if (restore_i) begin
        restore_low_q <= {1'b0, slot_offset_q[target_i][HALF-1:0]} + {1'b0, free_count[HALF-1:0]};
        restore_offset_high_q <= slot_offset_q[target_i][XLEN-1:HALF];
        restore_free_high_q <= free_count[XLEN-1:HALF];
        restore_instret_q <= slot_instret_q[target_i];
        restore_instret_step_q <= slot_instret_step_q[target_i];
        restore_instret_ones_q <= &slot_instret_q[target_i][HALF-1:1];
      end
      if (restore_q) begin
        instret_o       <= restore_instret;
        sent_q          <= {restore_high, restore_low_q[HALF-1:0]};
        sent_step_q     <= 1'b0;
        sent_low_ones_q <= &restore_low_q[HALF-1:0];
      end else begin
        sent_q          <= mcycle_o;
        sent_step_q     <= free_run_q || lead_run_i;
        sent_low_ones_q <= &mcycle_o[HALF-1:0];
      end
    end
  end

  // The value sent lags by its step like the counts, and its high half takes
  // the carry from a registered flag as the free count does
  assign mcycle_o = {
    sent_q[XLEN-1:HALF] + HALF'(sent_step_q && sent_low_ones_q),
    sent_q[HALF-1:0] + HALF'(sent_step_q)
  };

  // The instret mirror takes the restored value in the cycle it is ready, with
  // the cores halted. The mcycle value sent keeps counting until the walk
  // writes it, so it is current when it reaches the cores, and the mirror
  // takes it in that cycle.
  always_comb begin
    instret_d      = instret_lane1;
    instret_step_d = instret_lane1_step;
    mcycle_d       = (load_mcycle != '0) ? mcycle_lane1 : mcycle_count;
    mcycle_step_d  = (load_mcycle == '0) && lead_run_i;
    if (restore_q) begin
      instret_d      = restore_instret_q;
      instret_step_d = restore_instret_step_q;
    end
    if (mcycle_sent_i) begin
      mcycle_d      = mcycle_sent_value_i;
      mcycle_step_d = 1'b0;
    end
    if (entry_i) begin
      instret_d      = '0;
      instret_step_d = '0;
      mcycle_d       = '0;
      mcycle_step_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      instret_q          <= '0;
      instret_step_q     <= '0;
      instret_low_ones_q <= 1'b0;
      mcycle_q           <= '0;
      mcycle_step_q      <= 1'b0;
      mcycle_low_ones_q  <= 1'b0;
      free_q             <= '0;
      free_run_q         <= 1'b0;
      free_low_ones_q    <= 1'b0;
      skip_q             <= 1'b0;
    end else begin
      instret_q          <= instret_d;
      instret_step_q     <= instret_step_d;
      instret_low_ones_q <= &instret_d[HALF-1:1];
      mcycle_q           <= mcycle_d;
      mcycle_step_q      <= mcycle_step_d;
      mcycle_low_ones_q  <= &mcycle_d[HALF-1:0];
      free_q             <= entry_i ? '0 : free_count;
      free_run_q         <= !entry_i && (free_run_q || lead_run_i);
      free_low_ones_q    <= !entry_i && (&free_count[HALF-1:0]);
      skip_q             <= !entry_i && !restore_q && skip_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Save per slot
  // ---------------------------------------------------------------------------

  // The offset is subtracted in two halves, so a slot's copy is written two
  // cycles after its boundary.

  logic                  save_q;
  logic [SLOT_IDX_W-1:0] save_slot_q;
  logic [      XLEN-1:0] save_instret_q;
  logic [           1:0] save_instret_step_q;
  logic [        HALF:0] save_low_q;
  logic [      HALF-1:0] save_mcycle_high_q;
  logic [      HALF-1:0] save_free_high_q;
  logic [      HALF-1:0] save_high;

  assign save_high = save_mcycle_high_q - save_free_high_q - HALF'(save_low_q[HALF]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_q              <= 1'b0;
      save_slot_q         <= '0;
      save_instret_q      <= '0;
      save_instret_step_q <= '0;
      save_low_q          <= '0;
      save_mcycle_high_q  <= '0;
      save_free_high_q    <= '0;
      slot_instret_q      <= '0;
      slot_instret_step_q <= '0;
      slot_offset_q       <= '0;
    end else begin
      save_q <= save_i && !entry_i;
      if (save_i) begin
        save_slot_q <= SLOT_IDX_W'(save_epoch_i.slot);
        save_instret_q <= instret_at_boundary;
        save_instret_step_q <= instret_boundary_step;
        save_low_q <= {1'b0, mcycle_at_boundary[HALF-1:0]} - {1'b0, free_count[HALF-1:0]};
        save_mcycle_high_q <= mcycle_at_boundary[XLEN-1:HALF];
        save_free_high_q <= free_count[XLEN-1:HALF];
      end

      if (entry_i) begin
        slot_instret_q[0] <= '0;
        slot_instret_step_q[0] <= '0;
        slot_offset_q[0] <= '0;
      end else if (save_q) begin
        slot_instret_q[save_slot_q] <= save_instret_q;
        slot_instret_step_q[save_slot_q] <= save_instret_step_q;
        slot_offset_q[save_slot_q] <= {save_high, save_low_q[HALF-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(halves_even, (XLEN % 2) == 0)

  `KUN_ASSERT(lane1_follows_lane0, rec_i[1].valid |-> rec_i[0].valid, clk_i, rst_ni)

  `KUN_ASSERT(instret_low_ones_exact, instret_low_ones_q == (&instret_q[HALF-1:1]), clk_i, rst_ni)

  `KUN_ASSERT(instret_step_max, instret_step_q <= 2'd2, clk_i, rst_ni)

  `KUN_ASSERT(mcycle_low_ones_exact, mcycle_low_ones_q == (&mcycle_q[HALF-1:0]), clk_i, rst_ni)
  `KUN_ASSERT(free_low_ones_exact, free_low_ones_q == (&free_q[HALF-1:0]), clk_i, rst_ni)
  `KUN_ASSERT(restore_instret_ones_exact, restore_instret_ones_q == (&restore_instret_q[HALF-1:1]),
              clk_i, rst_ni)
  `KUN_ASSERT(restore_instret_step_max, restore_instret_step_q <= 2'd2, clk_i, rst_ni)
  `KUN_ASSERT(sent_low_ones_exact, sent_low_ones_q == (&sent_q[HALF-1:0]), clk_i, rst_ni)

  // Split sums against the whole 64-bit sums, as the split-carry proof holds them
  `KUN_ASSERT(free_count_whole, free_count == free_q + XLEN'(free_run_q), clk_i, rst_ni)
  `KUN_ASSERT(instret_count_whole, instret_count == instret_q + XLEN'(instret_step_q), clk_i,
              rst_ni)
  `KUN_ASSERT(mcycle_count_whole, mcycle_count == mcycle_q + XLEN'(mcycle_step_q), clk_i, rst_ni)
  `KUN_ASSERT(sent_whole, mcycle_o == sent_q + XLEN'(sent_step_q), clk_i, rst_ni)
  `KUN_ASSERT(restore_instret_whole,
              restore_instret == restore_instret_q + XLEN'(restore_instret_step_q), clk_i, rst_ni)
  `KUN_ASSERT(save_instret_step_max, save_instret_step_q <= 2'd2, clk_i, rst_ni)

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_step
    `KUN_ASSERT(slot_instret_step_max, slot_instret_step_q[slot] <= 2'd2, clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // Checker copies of the whole sums
  logic [SLOT_IDX_W-1:0] check_slot;
  logic [      XLEN-1:0] check_offset;
  logic [      XLEN-1:0] check_restore;
  logic [      XLEN-1:0] check_instret;

  assign check_slot    = SLOT_IDX_W'(save_epoch_i.slot);
  assign check_offset  = mcycle_at_boundary - free_count;
  assign check_restore = slot_offset_q[target_i] + free_count;
  assign check_instret = instret_at_boundary + XLEN'(instret_boundary_step);

  logic [SLOTS-1:0][XLEN-1:0] saved_instret;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      saved_instret[slot] = slot_instret_q[slot] + XLEN'(slot_instret_step_q[slot]);
    end
  end

  // Every boundary leaves both mirrors in its slot
  `KUN_ASSERT(mirrors_saved_at_boundary, ($past(save_i && !entry_i, 2) && !$past(entry_i)
                                         ) |-> ((saved_instret[$past(check_slot, 2)] == $past
                                         (check_instret, 2)) && (slot_offset_q[$past(check_slot, 2)
                                         ] == $past(check_offset, 2))), clk_i, rst_ni)

  `KUN_ASSERT(restore_sum_whole, $past(restore_i, 2) |-> (mcycle_o == $past(check_restore, 2)),
              clk_i, rst_ni)
`endif

endmodule
