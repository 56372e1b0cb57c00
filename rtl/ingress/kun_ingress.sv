// =============================================================================
// kun_ingress.sv
// Core port capture, routing, records and skew lines
// =============================================================================

module kun_ingress
  import kun_pkg::*;
  import kun_ingress_pkg::*;
#(
    parameter int unsigned SHADOW_CSRS = NUM_CSR
) (
    input  logic                                               clk_i,
    input  logic                                               clk_check_i,
    input  logic                                               rst_ni,
    input  kun_cfg_t                                           cfg_i,
    input  kun_mode_e                                          mode_i,
    input  logic              [    SKEW_W-1:0]                 skew_i,
    input  logic                                               flush_i,
    input  logic                                               rollback_i,
    input  logic                                               slot_free_i,
    input  logic                                               slot_ready_i,
    input  logic                                               close_wait_i,
    input  kun_retire_lanes_t [ NUM_CORES-1:0]                 core_retire_i,
    input  logic              [ NUM_CORES-1:0]                 core_dreq_valid_i,
    output logic              [ NUM_CORES-1:0]                 core_dreq_ready_o,
    input  kun_dreq_t         [ NUM_CORES-1:0]                 core_dreq_i,
    output kun_drsp_t         [ NUM_CORES-1:0]                 core_drsp_o,
    input  logic              [ NUM_CORES-1:0]                 core_freq_valid_i,
    output logic              [ NUM_CORES-1:0]                 core_freq_ready_o,
    input  kun_freq_t         [ NUM_CORES-1:0]                 core_freq_i,
    output kun_frsp_t         [ NUM_CORES-1:0]                 core_frsp_o,
    input  logic              [ NUM_CORES-1:0]                 core_halt_ack_i,
    output logic              [ NUM_CORES-1:0][CORE_IRQ_W-1:0] core_irq_o,
    input  logic              [ NUM_CORES-1:0][   NUM_IRQ-1:0] irq_sync_i,
    input  logic                                               bus_err_irq_i,
    input  logic              [CORE_IRQ_W-1:0]                 lead_irq_i,
    output logic              [ NUM_CORES-1:0]                 split_dreq_valid_o,
    input  logic              [ NUM_CORES-1:0]                 split_dreq_ready_i,
    output kun_dreq_t         [ NUM_CORES-1:0]                 split_dreq_o,
    input  kun_drsp_t         [ NUM_CORES-1:0]                 split_drsp_i,
    output logic              [ NUM_CORES-1:0]                 fetch_valid_o,
    input  logic              [ NUM_CORES-1:0]                 fetch_ready_i,
    output kun_freq_t         [ NUM_CORES-1:0]                 fetch_req_o,
    input  kun_frsp_t         [ NUM_CORES-1:0]                 fetch_rsp_i,
    output logic                                               st_valid_o,
    input  logic                                               st_ready_i,
    input  logic                                               st_hold_i,
    output kun_dreq_t                                          st_req_o,
    output logic                                               st_device_o,
    output logic                                               ld_valid_o,
    input  logic                                               ld_ready_i,
    output kun_dreq_t                                          ld_req_o,
    input  kun_drsp_t                                          ld_rsp_i,
    output logic                                               chk_valid_o,
    input  logic                                               chk_ready_i,
    output kun_dreq_t                                          chk_req_o,
    output logic                                               chk_device_o,
    input  kun_drsp_t                                          chk_rsp_i,
    output logic                                               chk_rsp_ready_o,
    output logic                                               cmp_lead_dreq_valid_o,
    output kun_dreq_t                                          cmp_lead_dreq_o,
    output logic                                               cmp_lead_dreq_device_o,
    output logic                                               cmp_trail_dreq_valid_o,
    output kun_dreq_t                                          cmp_trail_dreq_o,
    output logic                                               cmp_lead_freq_valid_o,
    output kun_freq_t                                          cmp_lead_freq_o,
    output logic                                               cmp_trail_freq_valid_o,
    output kun_freq_t                                          cmp_trail_freq_o,
    output kun_rec_lanes_t                                     lead_rec_o,
    output kun_rec_lanes_t                                     trail_rec_o,
    output logic              [ NUM_STALL-1:0]                 stall_o
);

  `include "kun_assert.svh"

  localparam int unsigned LEAD = 0;
  localparam int unsigned TRAIL = 1;

  // ---------------------------------------------------------------------------
  // Port enable after reset
  // ---------------------------------------------------------------------------

  // Ready outputs toward the cores are qualified by a flop that is clear in
  // reset, so no request is accepted while the logic behind the port is
  // still in reset.
  logic ports_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ports_live_q <= 1'b0;
    end else begin
      ports_live_q <= 1'b1;
    end
  end

  logic split;
  logic lockstep;

  assign split    = (mode_i == MODE_SPLIT);
  assign lockstep = !split;

  // ---------------------------------------------------------------------------
  // Leading data requests: queue, classify, route
  // ---------------------------------------------------------------------------

  logic                  lead_in_valid;
  logic                  lead_in_ready;
  logic                  lead_out_valid;
  logic                  lead_out_ready;
  kun_dreq_t             lead_head;
  kun_ingress_lead_req_t lead_out;
  logic                  lead_accept;

  // From the cycle after detection no new leading request is taken, and a
  // taken one stays in the queue until the flush drops it.
  assign lead_in_valid = lockstep && ports_live_q && core_dreq_valid_i[LEAD] && !rollback_i;
  assign lead_accept   = lead_in_valid && lead_in_ready;

  // A two-entry queue rather than a register slice, so that a rollback can
  // drop a request that was accepted but not yet routed.
  kun_fifo #(
      .WIDTH($bits(kun_dreq_t)),
      .DEPTH(2)
  ) u_lead_queue (
      .clk_i       (clk_check_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i || split),
      .push_valid_i(lead_in_valid),
      .push_ready_o(lead_in_ready),
      .push_data_i (core_dreq_i[LEAD]),
      .pop_valid_o (lead_out_valid),
      .pop_ready_i (lead_out_ready),
      .pop_data_o  (lead_head),
      .count_o     (),
      .empty_o     (),
      .full_o      ()
  );

  // Device range of the queue head. A request leaves the queue no earlier
  // than the cycle after it is taken, so the range check runs on the queue
  // register and the core port drives the queue with no logic on its data.
  kun_bus_dev_match u_head_device (
      .enable_i(cfg_i.dev_enable),
      .base_i  (cfg_i.dev_base),
      .limit_i (cfg_i.dev_limit),
      .addr_i  (lead_head.addr),
      .hit_o   (lead_out.device)
  );

  assign lead_out.req = lead_head;

  // A store held by the policy's threshold hold stays at the queue head, so
  // the queue fills and the ready falls as it does for a full store buffer.
  logic to_store;
  logic to_load;
  logic to_check;

  assign to_store     = (lead_out.req.op == DOP_STORE);
  assign to_load      = (lead_out.req.op == DOP_LOAD) && !lead_out.device;
  assign to_check     = !to_store && !to_load;

  assign st_valid_o   = lead_out_valid && to_store && !st_hold_i && !rollback_i;
  assign st_req_o     = lead_out.req;
  assign st_device_o  = lead_out.device;
  assign ld_valid_o   = lead_out_valid && to_load && !rollback_i;
  assign ld_req_o     = lead_out.req;
  assign chk_valid_o  = lead_out_valid && to_check && !rollback_i;
  assign chk_req_o    = lead_out.req;
  assign chk_device_o = lead_out.device;

  always_comb begin
    lead_out_ready = chk_ready_i;
    if (to_store) begin
      lead_out_ready = st_ready_i && !st_hold_i;
    end else if (to_load) begin
      lead_out_ready = ld_ready_i;
    end
    if (rollback_i) begin
      lead_out_ready = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Leading data responses
  // ---------------------------------------------------------------------------

  // Store-buffer responses have no ready and win; the io unit holds its
  // response until the cycle is free.
  kun_drsp_t lead_drsp;

  assign chk_rsp_ready_o = !ld_rsp_i.valid;
  assign lead_drsp       = ld_rsp_i.valid ? ld_rsp_i : (chk_rsp_i.valid ? chk_rsp_i : '0);

  // ---------------------------------------------------------------------------
  // Skew lines toward the trailing core
  // ---------------------------------------------------------------------------

  kun_ingress_trail_in_t lead_inputs;
  kun_ingress_trail_in_t trail_inputs;

  // A halt without drain, and the leading core's acknowledge, stop its
  // responses at once. The trailing core sees the same stream SKEW cycles
  // later, so it stops at its own halt and the two cores keep identical
  // inputs. A rollback also stops both ready flags until the leading core
  // acknowledges. From then on a request the core still holds is taken and
  // discarded, so a core that does not withdraw a request at the halt cannot
  // hand it over at the resume.
  logic lead_discard;
  logic lead_fetch_ready;

  assign lead_discard     = rollback_i && core_halt_ack_i[LEAD] && ports_live_q;
  assign lead_fetch_ready = (fetch_ready_i[LEAD] && ports_live_q && !rollback_i) || lead_discard;

  always_comb begin
    lead_inputs = '{
        dreq_ready: (lead_in_ready && ports_live_q && !rollback_i) || lead_discard,
        drsp: lead_drsp,
        freq_ready: lead_fetch_ready,
        frsp: fetch_rsp_i[LEAD]
    };
    lead_inputs.drsp.valid = lead_drsp.valid && !flush_i && !rollback_i && !core_halt_ack_i[LEAD];
    lead_inputs.frsp.valid = fetch_rsp_i[LEAD].valid && !flush_i && !rollback_i &&
        !core_halt_ack_i[LEAD];
  end

  // The line is cleared when the trailing core acknowledges a halt, and only
  // then. It must keep what the leading core receives after its resume while
  // the trailing core, SKEW cycles behind, still holds its acknowledge.
  logic trail_ack_q;
  logic trail_ack_rise;

  always_ff @(posedge clk_check_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trail_ack_q <= 1'b0;
    end else begin
      trail_ack_q <= core_halt_ack_i[TRAIL];
    end
  end

  assign trail_ack_rise = core_halt_ack_i[TRAIL] && !trail_ack_q;

  kun_skew_line #(
      .WIDTH($bits(kun_ingress_trail_in_t))
  ) u_trail_inputs (
      .clk_i  (clk_check_i),
      .rst_ni (rst_ni),
      .flush_i(split || trail_ack_rise),
      .skew_i (skew_i),
      .data_i (lead_inputs),
      .first_o(),
      .data_o (trail_inputs)
  );

  // Marks the readies that take a request only to discard it, so the
  // trailing core's counterpart is dropped SKEW cycles later too.
  logic trail_discard;

  kun_skew_line #(
      .WIDTH(1)
  ) u_trail_discard (
      .clk_i  (clk_check_i),
      .rst_ni (rst_ni),
      .flush_i(split || trail_ack_rise),
      .skew_i (skew_i),
      .data_i (lead_discard),
      .first_o(),
      .data_o (trail_discard)
  );

  // Interrupt lines have their own line, which a halt does not clear, so the
  // trailing core sees every change SKEW cycles after the leading core across
  // a rollback too.
  logic [CORE_IRQ_W-1:0] trail_irq;

  kun_skew_line #(
      .WIDTH(CORE_IRQ_W)
  ) u_trail_irq (
      .clk_i  (clk_check_i),
      .rst_ni (rst_ni),
      .flush_i(split),
      .skew_i (skew_i),
      .data_i (lead_irq_i),
      .first_o(),
      .data_o (trail_irq)
  );

  // ---------------------------------------------------------------------------
  // Requests toward the comparator
  // ---------------------------------------------------------------------------

  kun_ingress_lead_seen_t lead_seen;
  // Only the address of the first stage is read, for the device check
  /* verilator lint_off UNUSEDSIGNAL */
  kun_ingress_lead_seen_t lead_first;
  /* verilator lint_on UNUSEDSIGNAL */
  kun_ingress_lead_seen_t lead_delayed;
  logic                   lead_fetch_accept;
  logic                   trail_dreq_accept;
  logic                   trail_fetch_accept;

  // A fetch discarded during a halt stays out of the line, as a discarded data
  // request does. The line is flushed with the squash, well before the resume,
  // so a discard written after the flush would reach the comparator with no
  // trailing counterpart once rollback_i falls.
  assign lead_fetch_accept = lockstep && core_freq_valid_i[LEAD] && fetch_ready_i[LEAD] &&
      ports_live_q && !rollback_i;
  assign lead_seen = '{
          dreq_valid: lead_accept,
          dreq: core_dreq_i[LEAD],
          freq_valid: lead_fetch_accept,
          freq: core_freq_i[LEAD]
      };

  kun_skew_line #(
      .WIDTH($bits(kun_ingress_lead_seen_t))
  ) u_lead_requests (
      .clk_i  (clk_check_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i || split),
      .skew_i (skew_i),
      .data_i (lead_seen),
      .first_o(lead_first),
      .data_o (lead_delayed)
  );

  // Comparison pauses during a rollback. The trailing core still presents
  // requests until its own halt, SKEW cycles after the leading core's, and
  // without the responses it would have had, so they can differ. A request
  // taken by a discarding ready is not compared either. The acknowledge
  // cannot stand in for that mark, because a core can still hold it high in
  // the first cycle after its release, in which its first request is taken.
  logic trail_compared;

  assign trail_compared         = !rollback_i && !trail_discard;
  assign trail_dreq_accept      = lockstep && core_dreq_valid_i[TRAIL] && trail_inputs.dreq_ready;
  assign trail_fetch_accept     = lockstep && core_freq_valid_i[TRAIL] && trail_inputs.freq_ready;

  assign cmp_lead_dreq_valid_o  = lead_delayed.dreq_valid && !rollback_i;
  assign cmp_lead_dreq_o        = lead_delayed.dreq;
  assign cmp_lead_freq_valid_o  = lead_delayed.freq_valid && !rollback_i;
  assign cmp_lead_freq_o        = lead_delayed.freq;
  assign cmp_trail_dreq_valid_o = trail_dreq_accept && trail_compared;
  assign cmp_trail_dreq_o       = core_dreq_i[TRAIL];
  assign cmp_trail_freq_valid_o = trail_fetch_accept && trail_compared;
  assign cmp_trail_freq_o       = core_freq_i[TRAIL];

  // ---------------------------------------------------------------------------
  // Device range of the delayed leading request
  // ---------------------------------------------------------------------------

  // The check runs on the line's first stage and its result follows the
  // request down a line of its own, so neither the core port nor the tap
  // multiplexer is in series with the bound compares.
  logic                first_device;
  logic [MAX_SKEW-2:0] device_line_q;

  kun_bus_dev_match u_first_device (
      .enable_i(cfg_i.dev_enable),
      .base_i  (cfg_i.dev_base),
      .limit_i (cfg_i.dev_limit),
      .addr_i  (lead_first.dreq.addr),
      .hit_o   (first_device)
  );

  always_ff @(posedge clk_check_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_line_q <= '0;
    end else if (flush_i || split) begin
      device_line_q <= '0;
    end else begin
      device_line_q <= {device_line_q[MAX_SKEW-3:0], first_device};
    end
  end

  // Bit k of the device line belongs to stage k + 1 of the request line
  always_comb begin
    cmp_lead_dreq_device_o = first_device;
    for (int tap = 2; tap <= MAX_SKEW; tap++) begin
      if (skew_i == SKEW_W'(tap)) begin
        cmp_lead_dreq_device_o = device_line_q[tap-2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement records
  // ---------------------------------------------------------------------------

  kun_ingress_format #(
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_lead_format (
      .clk_i   (clk_check_i),
      .rst_ni  (rst_ni),
      .enable_i(lockstep),
      .cfg_i   (cfg_i),
      .retire_i(core_retire_i[LEAD]),
      .rec_o   (lead_rec_o)
  );

  kun_ingress_format #(
      .SHADOW_CSRS(SHADOW_CSRS)
  ) u_trail_format (
      .clk_i   (clk_check_i),
      .rst_ni  (rst_ni),
      .enable_i(lockstep),
      .cfg_i   (cfg_i),
      .retire_i(core_retire_i[TRAIL]),
      .rec_o   (trail_rec_o)
  );

  // ---------------------------------------------------------------------------
  // Core-facing ports
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      split_dreq_valid_o[core] = split && ports_live_q && core_dreq_valid_i[core];
      split_dreq_o[core]       = core_dreq_i[core];
    end

    // Set 0 fetches for core 0 in every mode, set 1 only in split mode
    fetch_valid_o[LEAD]  = ports_live_q && core_freq_valid_i[LEAD] && !rollback_i;
    fetch_req_o[LEAD]    = core_freq_i[LEAD];
    fetch_valid_o[TRAIL] = split && ports_live_q && core_freq_valid_i[TRAIL];
    fetch_req_o[TRAIL]   = core_freq_i[TRAIL];

    if (split) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        core_dreq_ready_o[core] = ports_live_q && split_dreq_ready_i[core];
        core_freq_ready_o[core] = ports_live_q && fetch_ready_i[core];
        core_drsp_o[core]       = split_drsp_i[core];
        core_frsp_o[core]       = fetch_rsp_i[core];
        core_irq_o[core]        = {bus_err_irq_i, irq_sync_i[core]};
      end
    end else begin
      core_dreq_ready_o[LEAD]  = lead_inputs.dreq_ready;
      core_freq_ready_o[LEAD]  = lead_inputs.freq_ready;
      core_drsp_o[LEAD]        = lead_inputs.drsp;
      core_frsp_o[LEAD]        = lead_inputs.frsp;
      core_irq_o[LEAD]         = lead_irq_i;
      core_dreq_ready_o[TRAIL] = trail_inputs.dreq_ready;
      core_freq_ready_o[TRAIL] = trail_inputs.freq_ready;
      core_drsp_o[TRAIL]       = trail_inputs.drsp;
      core_frsp_o[TRAIL]       = trail_inputs.frsp;
      core_irq_o[TRAIL]        = trail_irq;

      // Responses the leading core took before detection are still in the
      // line. The trailing core gets none of them, so neither core takes a
      // response after detection.
      if (rollback_i) begin
        core_drsp_o[TRAIL].valid = 1'b0;
        core_frsp_o[TRAIL].valid = 1'b0;
      end
    end

    // In split mode no response reaches either core after a halt without
    // drain, and in every mode none reaches a core that acknowledges a halt
    for (int core = 0; core < NUM_CORES; core++) begin
      if ((flush_i && split) || core_halt_ack_i[core]) begin
        core_drsp_o[core].valid = 1'b0;
        core_frsp_o[core].valid = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Leading-core stall cause
  // ---------------------------------------------------------------------------

  // A cycle in which the leading core holds a data request that is not taken
  // is charged to what blocks the oldest queued request. A boundary that
  // waits while a slot is free waits for that slot's undo bank to wake.
  logic                 lead_held;
  logic                 bank_waking;
  logic [NUM_STALL-1:0] stall_d;
  logic [NUM_STALL-1:0] stall_q;

  assign lead_held   = ports_live_q && core_dreq_valid_i[LEAD] && !core_dreq_ready_o[LEAD];
  assign bank_waking = slot_free_i && !slot_ready_i;

  always_comb begin
    stall_d = '0;
    if (lead_held) begin
      if (rollback_i) begin
        stall_d[STALL_ROLLBACK] = 1'b1;
      end else if (lockstep && lead_out_valid && to_store && !st_ready_i) begin
        stall_d[STALL_SB_FULL] = 1'b1;
      end else if (lockstep && lead_out_valid && to_store && st_hold_i) begin
        stall_d[bank_waking?STALL_BANK_WAKE : STALL_NO_SLOT] = 1'b1;
      end else if (lockstep && lead_out_valid && to_check && !chk_ready_i) begin
        if (close_wait_i && !slot_free_i) begin
          stall_d[STALL_NO_SLOT] = 1'b1;
        end else if (close_wait_i && bank_waking) begin
          stall_d[STALL_BANK_WAKE] = 1'b1;
        end else begin
          stall_d[STALL_DRAIN] = 1'b1;
        end
      end else begin
        stall_d[STALL_BUS] = 1'b1;
      end
    end
  end

  // The cause is decoded from the core ports within the cycle, so it is
  // registered before it leaves the unit and reaches the counters a cycle
  // late. It runs on clk_i because split-mode stalls are counted too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      stall_q <= stall_d;
    end
  end

  assign stall_o = stall_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(one_route, $onehot0({st_valid_o, ld_valid_o, chk_valid_o}), clk_i, rst_ni)
  `KUN_ASSERT(held_store_not_routed, st_hold_i |-> !st_valid_o, clk_i, rst_ni)
  `KUN_ASSERT(ready_only_when_live, |core_dreq_ready_o |-> ports_live_q, clk_i, rst_ni)
  `KUN_ASSERT(no_response_collision, !(ld_rsp_i.valid && chk_rsp_i.valid && chk_rsp_ready_o),
              clk_i, rst_ni)
  `KUN_ASSERT(trail_fetch_not_on_bus, lockstep |-> !fetch_valid_o[TRAIL], clk_i, rst_ni)
  // Nothing moves during a rollback but discarded requests
  logic rollback_routes;
  logic rollback_taken;
  logic rollback_answers;

  assign rollback_routes = st_valid_o || ld_valid_o || chk_valid_o || fetch_valid_o[LEAD];
  assign rollback_taken = core_dreq_ready_o[LEAD] || core_freq_ready_o[LEAD];
  assign rollback_answers = core_drsp_o[LEAD].valid || core_frsp_o[LEAD].valid ||
                            core_drsp_o[TRAIL].valid || core_frsp_o[TRAIL].valid;

  `KUN_ASSERT(no_request_in_rollback, rollback_i |-> !rollback_routes, clk_i, rst_ni)
  `KUN_ASSERT(discard_only_when_acknowledged,
              (rollback_i && rollback_taken) |-> core_halt_ack_i[LEAD], clk_i, rst_ni)
  `KUN_ASSERT(no_response_in_rollback, rollback_i |-> !rollback_answers, clk_i, rst_ni)
  `KUN_ASSERT(discard_not_compared, rollback_i |-> !(lead_seen.dreq_valid || lead_seen.freq_valid),
              clk_i, rst_ni)
  `KUN_ASSERT(one_stall_cause, $onehot0(stall_d), clk_i, rst_ni)
  `KUN_ASSERT(stall_cause_registered, lead_held |=> (stall_o != '0), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Checker: once the ranges have held for the length of the line, the device
  // bit at the tap equals a check of the delayed address itself
  typedef struct packed {
    logic [NUM_DEV_RANGES-1:0]              enable;
    logic [NUM_DEV_RANGES-1:0][PADDR_W-1:0] base;
    logic [NUM_DEV_RANGES-1:0][PADDR_W-1:0] limit;
  } dev_ranges_t;

  dev_ranges_t              ranges;
  dev_ranges_t              ranges_q;
  logic        [SKEW_W-1:0] ranges_age_q;
  logic                     delayed_device;
  logic                     device_settled;

  assign ranges = '{enable: cfg_i.dev_enable, base: cfg_i.dev_base, limit: cfg_i.dev_limit};

  always_ff @(posedge clk_check_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranges_q     <= '0;
      ranges_age_q <= '0;
    end else begin
      ranges_q <= ranges;
      if (ranges != ranges_q) begin
        ranges_age_q <= '0;
      end else if (ranges_age_q != SKEW_W'(MAX_SKEW)) begin
        ranges_age_q <= ranges_age_q + SKEW_W'(1);
      end
    end
  end

  kun_bus_dev_match u_delayed_device (
      .enable_i(cfg_i.dev_enable),
      .base_i  (cfg_i.dev_base),
      .limit_i (cfg_i.dev_limit),
      .addr_i  (lead_delayed.dreq.addr),
      .hit_o   (delayed_device)
  );

  assign device_settled = lead_delayed.dreq_valid && (ranges_age_q == SKEW_W'(MAX_SKEW));

  `KUN_ASSERT(device_line_matches_address,
              device_settled |-> (cmp_lead_dreq_device_o == delayed_device), clk_check_i, rst_ni)
`endif

  // Trailing discards only while the trailing core is still held
  for (genvar delay = 1; delay <= MAX_SKEW; delay++) begin : g_trail_discard
    `KUN_ASSERT(discard_follows_rollback,
                ((skew_i == SKEW_W'(delay)) && trail_discard) |-> $past(rollback_i, delay),
                clk_check_i, rst_ni)
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_ack_gate
    `KUN_ASSERT(no_response_after_ack,
                core_halt_ack_i[core] |-> !(core_drsp_o[core].valid || core_frsp_o[core].valid),
                clk_i, rst_ni)
  end

endmodule
