// =============================================================================
// kun_control_errlog.sv
// First-error log, error count and bus-error record
// =============================================================================

module kun_control_errlog
  import kun_pkg::*;
  import kun_control_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  kun_err_t          [        NUM_ERR_SRC-1:0] err_i,
    input  logic                                        clear_i,
    input  logic                                        bus_clear_i,
    output kun_err_t                                    first_err_o,
    output logic              [$clog2(NUM_ERR_SRC)-1:0] first_src_o,
    output logic              [              CNT_W-1:0] count_o,
    output logic                                        bus_err_o,
    output logic              [            PADDR_W-1:0] bus_addr_o,
    output kun_epoch_t                                  bus_epoch_o,
    input  logic                                        rollback_i,
    input  logic                                        escalate_i,
    input  logic                                        target_logged_i,
    input  kun_epoch_t                                  target_epoch_i,
    input  kun_epoch_t                                  open_epoch_i,
    input  logic              [               SLOT_W:0] epochs_i,
    output kun_rollback_log_t                           rollback_log_o
);

  `include "kun_assert.svh"

  localparam int unsigned SRC_W = $clog2(NUM_ERR_SRC);
  localparam int unsigned NUM_W = $clog2(NUM_ERR_SRC + 1);

  // ---------------------------------------------------------------------------
  // Source selection
  // ---------------------------------------------------------------------------

  logic                     any_err;
  logic       [  SRC_W-1:0] err_src;
  kun_err_t                 err_sel;
  logic                     any_bus;
  logic       [PADDR_W-1:0] bus_sel_addr;
  kun_epoch_t               bus_sel_epoch;
  logic       [  NUM_W-1:0] err_num;

  always_comb begin
    any_err = 1'b0;
    err_src = '0;
    err_sel = '0;
    any_bus = 1'b0;
    bus_sel_addr = '0;
    bus_sel_epoch = '0;
    err_num = '0;
    for (int src = NUM_ERR_SRC - 1; src >= 0; src--) begin
      if (err_i[src].valid) begin
        any_err = 1'b1;
        err_src = SRC_W'(src);
        err_sel = err_i[src];
        err_num = err_num + NUM_W'(1);
      end
      if (err_i[src].valid && err_i[src].cause == ERR_BUS_WRITE) begin
        any_bus = 1'b1;
        bus_sel_addr = err_i[src].addr;
        bus_sel_epoch = err_i[src].epoch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First-error log
  // ---------------------------------------------------------------------------

  // An error in the cycle of a clear is logged after the clear, so that no
  // report falls between the old log and the new one.
  kun_err_t             first_err_d;
  kun_err_t             first_err_q;
  logic     [SRC_W-1:0] first_src_d;
  logic     [SRC_W-1:0] first_src_q;

  always_comb begin
    first_err_d = first_err_q;
    first_src_d = first_src_q;
    if (clear_i) begin
      first_err_d = '0;
      first_src_d = '0;
    end
    if (any_err && !first_err_d.valid) begin
      first_err_d = err_sel;
      first_src_d = err_src;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_err_q <= '0;
      first_src_q <= '0;
    end else begin
      first_err_q <= first_err_d;
      first_src_q <= first_src_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Error count
  // ---------------------------------------------------------------------------

  // The number of reports is registered before the saturating add. A clear
  // drops the reports of the cycle before it, as it does in the log.
  logic [NUM_W-1:0] err_num_q;
  logic [  CNT_W:0] count_sum;
  logic [CNT_W-1:0] count_d;
  logic [CNT_W-1:0] count_q;

  assign count_sum = {1'b0, count_q} + (CNT_W + 1)'(err_num_q);

  always_comb begin
    if (clear_i) begin
      count_d = '0;
    end else if (count_sum[CNT_W]) begin
      count_d = '1;
    end else begin
      count_d = count_sum[CNT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_num_q <= '0;
      count_q   <= '0;
    end else begin
      err_num_q <= err_num;
      count_q   <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Bus-error record
  // ---------------------------------------------------------------------------

  // A write error response in the cycle of a clear sets the status again.
  logic                     bus_err_q;
  logic       [PADDR_W-1:0] bus_addr_q;
  kun_epoch_t               bus_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_q   <= 1'b0;
      bus_addr_q  <= '0;
      bus_epoch_q <= '0;
    end else begin
      bus_err_q <= (bus_err_q && !bus_clear_i) || any_bus;
      if (any_bus) begin
        bus_addr_q  <= bus_sel_addr;
        bus_epoch_q <= bus_sel_epoch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rollback log
  // ---------------------------------------------------------------------------

  // The sequencer's rollback flag rises in the cycle after detection, so the
  // target is taken in the cycle after the rise. A target opened in mode 1
  // escalates in that cycle and is not logged, and neither is a rollback
  // already ended by an escalation. As in the first-error log, a rollback in
  // the cycle of a clear is logged after the clear.
  logic              rollback_prev_q;
  logic              take_q;
  logic              take;
  kun_rollback_log_t rollback_log_d;
  kun_rollback_log_t rollback_log_q;

  assign take = take_q && rollback_i && !escalate_i && target_logged_i;

  always_comb begin
    rollback_log_d = rollback_log_q;
    if (clear_i) begin
      rollback_log_d = '0;
    end
    if (take) begin
      rollback_log_d = '{
          valid: 1'b1,
          epochs: epochs_i,
          open: open_epoch_i,
          target: target_epoch_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_prev_q <= 1'b0;
      take_q          <= 1'b0;
      rollback_log_q  <= '0;
    end else begin
      rollback_prev_q <= rollback_i;
      take_q          <= rollback_i && !rollback_prev_q;
      rollback_log_q  <= rollback_log_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign first_err_o    = first_err_q;
  assign first_src_o    = first_src_q;
  assign count_o        = count_q;
  assign bus_err_o      = bus_err_q;
  assign bus_addr_o     = bus_addr_q;
  assign bus_epoch_o    = bus_epoch_q;
  assign rollback_log_o = rollback_log_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(first_err_held, (first_err_q.valid && !clear_i) |=> ($stable(first_err_q) && $stable
                              (first_src_q)), clk_i, rst_ni)

  `KUN_ASSERT(count_no_decrease, !clear_i |=> (count_q >= $past(count_q)), clk_i, rst_ni)

  `KUN_ASSERT(bus_err_set, any_bus |=> bus_err_q, clk_i, rst_ni)

  `KUN_ASSERT(error_at_clear_kept,
              (clear_i && any_err) |=> (first_err_q.valid ##1 (count_q != '0)), clk_i, rst_ni)

  // The restored epochs run from the target to the open epoch. The span is
  // taken modulo the width of the epoch number, which is how the epochs wrap
  // only while the slots fill the slot field exactly.
  logic [SLOT_W:0] epoch_span;

  assign epoch_span = open_epoch_i - target_epoch_i + 1'b1;

  `KUN_ASSERT_INIT(slots_fill_epoch, NUM_SLOTS == 2 ** SLOT_W)

  `KUN_ASSERT(rollback_epochs_range,
              take |-> ((epochs_i != '0) && (epochs_i <= (SLOT_W + 1)'(NUM_SLOTS))), clk_i, rst_ni)

  `KUN_ASSERT(rollback_epochs_span, take |-> (epoch_span == epochs_i), clk_i, rst_ni)

  `KUN_ASSERT(rollback_logged, take |=> rollback_log_q.valid, clk_i, rst_ni)

endmodule
