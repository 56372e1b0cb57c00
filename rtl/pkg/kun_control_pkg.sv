// =============================================================================
// kun_control_pkg.sv
// Control unit states, status record and counter order
// =============================================================================

package kun_control_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Counter order: events, cycles, gated cycles, stall causes, bank cycles
  localparam int unsigned CNT_CYCLES = 6;
  localparam int unsigned CNT_GATED = 7;
  localparam int unsigned CNT_STALL = 8;
  localparam int unsigned CNT_BANK = CNT_STALL + NUM_STALL;
  localparam int unsigned NUM_COUNT = CNT_BANK + NUM_SLOTS;

  // ---------------------------------------------------------------------------
  // Run state and status
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RUN_HALTED  = 2'd0,
    RUN_STARTED = 2'd1,
    RUN_BUSY    = 2'd2,
    RUN_RUNNING = 2'd3
  } kun_run_state_e;

  // STATUS register fields, highest bit first
  typedef struct packed {
    logic      bus_err;
    logic      selftest_fail;
    logic      selftest_busy;
    logic      fault;
    logic      running;
    logic      mode_busy;
    kun_mode_e mode;
  } kun_control_status_t;

  // ROLLBACK_LOG fields, highest bit first
  typedef struct packed {
    logic            valid;
    logic [SLOT_W:0] epochs;
    kun_epoch_t      open;
    kun_epoch_t      target;
  } kun_rollback_log_t;

endpackage
