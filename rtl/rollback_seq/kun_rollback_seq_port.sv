// =============================================================================
// kun_rollback_seq_port.sv
// Restore ports, trailing halt and acknowledge timers
// =============================================================================

module kun_rollback_seq_port
  import kun_pkg::*;
#(
    parameter int unsigned SHADOW_CSRS = NUM_CSR,
    localparam int unsigned SHADOW_ENTRIES = NUM_INT + NUM_FP + SHADOW_CSRS,
    localparam int unsigned WR_STEPS = (SHADOW_ENTRIES + NUM_LANES - 1) / NUM_LANES,
    localparam int unsigned WR_STEP_W = $clog2(WR_STEPS + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  kun_cfg_t                           cfg_i,
    input  kun_mode_e                          mode_i,
    input  logic               [   SKEW_W-1:0] skew_i,
    input  logic               [NUM_CORES-1:0] halt_i,
    input  logic                               drain_i,
    input  logic                               inv_i,
    input  logic                               pc_split_i,
    input  logic                               pc_lock_i,
    input  logic                               pc_exit_i,
    input  logic                               pc_restore_i,
    input  logic                               entry_write_i,
    input  logic               [WR_STEP_W-1:0] entry_step_i,
    input  logic                               restore_write_i,
    input  kun_rest_wr_lanes_t                 rest_wr_i,
    input  logic               [     XLEN-1:0] shadow_pc_i,
    input  logic               [     XLEN-1:0] target_pc_i,
    input  logic               [NUM_CORES-1:0] core_halt_ack_i,
    input  logic               [NUM_CORES-1:0] core_held_i,
    input  logic                               halt_wait_i,
    input  logic                               inv_wait_i,
    input  logic               [NUM_CORES-1:0] inv_seen_i,
    input  logic                               wait_restart_i,
    input  logic                               bus_idle_i,
    output kun_restore_t       [NUM_CORES-1:0] core_restore_o,
    output logic               [NUM_CORES-1:0] halt_acked_o,
    output logic                               halt_line_full_o,
    output logic               [NUM_CORES-1:0] ack_expired_o
);

  `include "kun_assert.svh"

  localparam int unsigned LEAD = 0;
  localparam int unsigned TRAIL = 1;
  localparam int unsigned TAP_W = $clog2(MAX_SKEW);

  // ---------------------------------------------------------------------------
  // Entry-state register writes
  // ---------------------------------------------------------------------------

  // Integer and FP entries are zero and listed CSRs take their reset values.
  kun_rwr_lanes_t entry_wr;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [SHADOW_IDX_W-1:0] idx;
      logic [        XLEN-1:0] value;
      idx   = SHADOW_IDX_W'(entry_step_i * NUM_LANES + lane);
      value = '0;
      if (idx >= SHADOW_IDX_W'(SHADOW_CSR_BASE)) begin
        value = CSR_RESET[idx-SHADOW_IDX_W'(SHADOW_CSR_BASE)];
      end
      entry_wr[lane] = '0;
      if (entry_write_i && (idx < SHADOW_IDX_W'(SHADOW_ENTRIES))) begin
        entry_wr[lane] = shadow_rwr(idx, value);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restore-walk register writes
  // ---------------------------------------------------------------------------

  // The shadow takes the same writes in the same cycle
  kun_rwr_lanes_t restore_wr;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      restore_wr[lane] = '0;
      if (restore_write_i && rest_wr_i[lane].valid) begin
        restore_wr[lane] = shadow_rwr(rest_wr_i[lane].idx, rest_wr_i[lane].data);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trailing halt follows the leading one by the skew in lockstep
  // ---------------------------------------------------------------------------

  logic [MAX_SKEW-1:0] halt_line_q;
  logic [MAX_SKEW-1:0] drain_line_q;
  logic                trail_halt;
  logic                trail_drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_line_q  <= '1;
      drain_line_q <= '0;
    end else begin
      halt_line_q  <= {halt_line_q[MAX_SKEW-2:0], halt_i[LEAD]};
      drain_line_q <= {drain_line_q[MAX_SKEW-2:0], drain_i};
    end
  end

  logic [TAP_W-1:0] skew_tap;

  assign skew_tap = TAP_W'(skew_i - SKEW_W'(1));

  // In the lockstep modes the trailing core's halt follows the leading one by
  // the skew, escalation included. In split mode both cores are driven alike.
  always_comb begin
    trail_halt  = halt_i[TRAIL];
    trail_drain = drain_i;
    if (mode_i != MODE_SPLIT) begin
      trail_halt  = halt_line_q[skew_tap];
      trail_drain = drain_line_q[skew_tap];
    end
  end

  // ---------------------------------------------------------------------------
  // Restore ports
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_restore_o[core]            = '0;
      core_restore_o[core].halt_req   = halt_i[core];
      core_restore_o[core].halt_drain = drain_i && halt_i[core];
      core_restore_o[core].inv_req    = inv_i;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        core_restore_o[core].wr[lane] = entry_wr[lane] | restore_wr[lane];
      end
      if (pc_split_i) begin
        core_restore_o[core].pc_load = 1'b1;
        core_restore_o[core].pc      = cfg_i.split_entry_pc[core];
      end else if (pc_lock_i) begin
        core_restore_o[core].pc_load = 1'b1;
        core_restore_o[core].pc      = cfg_i.lock_entry_pc;
      end else if (pc_exit_i) begin
        core_restore_o[core].pc_load = 1'b1;
        core_restore_o[core].pc      = (core == LEAD) ? shadow_pc_i : cfg_i.split_entry_pc[core];
      end else if (pc_restore_i) begin
        core_restore_o[core].pc_load = 1'b1;
        core_restore_o[core].pc      = target_pc_i;
      end
    end
    core_restore_o[TRAIL].halt_req   = trail_halt;
    core_restore_o[TRAIL].halt_drain = trail_drain && trail_halt;
  end

  // ---------------------------------------------------------------------------
  // Halt acknowledges
  // ---------------------------------------------------------------------------

  logic [NUM_CORES-1:0] port_halt;
  logic [NUM_CORES-1:0] port_drain;
  logic [NUM_CORES-1:0] port_halt_q;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      port_halt[core]  = core_restore_o[core].halt_req;
      port_drain[core] = core_restore_o[core].halt_drain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_halt_q <= '1;
    end else begin
      port_halt_q <= port_halt;
    end
  end

  // In lockstep the trailing core's halt_req belongs to the leading core's
  // current halt only once that halt has been high for SKEW + 1 cycles.
  // Before that it is the tail of the previous halt, which neither starts
  // the core's timer nor carries its acknowledge. A halt that rises right
  // after a resume meets such a tail until the trailing core's own release.
  logic [ MAX_SKEW-1:0] halt_span;
  logic [NUM_CORES-1:0] halt_own;
  logic [NUM_CORES-1:0] halt_current;

  always_comb begin
    for (int tap = 0; tap < MAX_SKEW; tap++) begin
      halt_span[tap] = halt_line_q[tap] || (TAP_W'(tap) > skew_tap);
    end
    halt_own = port_halt;
    if (mode_i != MODE_SPLIT) begin
      halt_own[TRAIL] = port_halt[TRAIL] && halt_i[LEAD] && &halt_span;
    end
    halt_current = halt_own & port_halt_q;
  end

  assign halt_acked_o = core_halt_ack_i & halt_current;

  // The trailing halt_req moves to the line at a change from split mode, so
  // the change waits until the line holds the current halt on every tap.
  assign halt_line_full_o = &halt_span;

  // ---------------------------------------------------------------------------
  // Acknowledge timers
  // ---------------------------------------------------------------------------

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_timer
    kun_rollback_seq_timer u_timer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .limit_i     (cfg_i.ack_timeout),
        .halt_wait_i (halt_wait_i),
        .halt_own_i  (halt_own[core]),
        .halt_acked_i(halt_acked_o[core]),
        .inv_wait_i  (inv_wait_i),
        .inv_seen_i  (inv_seen_i[core]),
        .restart_i   (wait_restart_i),
        .bus_idle_i  (bus_idle_i),
        .held_i      (core_held_i[core]),
        .drain_i     (port_drain[core]),
        .expired_o   (ack_expired_o[core])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar delay = 1; delay <= MAX_SKEW; delay++) begin : g_trail_delay
    `KUN_ASSERT(
        trail_halt_follows_lead,
        (((mode_i != MODE_SPLIT) && (skew_i == SKEW_W'(delay))) |-> ((port_halt[TRAIL] == $past(
        port_halt[LEAD], delay)) && (port_drain[TRAIL] == $past(port_drain[LEAD], delay)))), clk_i,
        rst_ni)
  end

  `KUN_ASSERT(trail_halt_kept_at_entry,
              ((mode_i != MODE_SPLIT) && $past(mode_i == MODE_SPLIT)) |-> (port_halt[TRAIL] && $past
              (port_halt[TRAIL]) && (port_drain[TRAIL] == $past(port_drain[TRAIL]))), clk_i, rst_ni)
  `KUN_ASSERT(one_pc_source, $onehot0({pc_split_i, pc_lock_i, pc_exit_i, pc_restore_i}), clk_i,
              rst_ni)
  `KUN_ASSERT(one_write_source, !(entry_write_i && restore_write_i), clk_i, rst_ni)

  // Both lanes on one register
  logic lanes_collide;

  assign lanes_collide = core_restore_o[LEAD].wr[0].valid && core_restore_o[LEAD].wr[1].valid &&
                         (core_restore_o[LEAD].wr[0].dest == core_restore_o[LEAD].wr[1].dest) &&
                         (core_restore_o[LEAD].wr[0].idx == core_restore_o[LEAD].wr[1].idx);

  `KUN_ASSERT(lanes_write_apart, !lanes_collide, clk_i, rst_ni)

endmodule
