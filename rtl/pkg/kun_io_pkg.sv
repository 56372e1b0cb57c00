// =============================================================================
// kun_io_pkg.sv
// Drain-point states and replay entry
// =============================================================================

package kun_io_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Drain-point sequence
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    IO_IDLE    = 3'd0,
    IO_CLOSE   = 3'd1,
    IO_SETTLE  = 3'd2,
    IO_WAIT    = 3'd3,
    IO_ISSUE   = 3'd4,
    IO_ACCESS  = 3'd5,
    IO_RESPOND = 3'd6
  } kun_io_state_e;

  // ---------------------------------------------------------------------------
  // Replay entry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic            valid;
    kun_epoch_t      epoch;
    kun_dreq_t       req;
    logic [XLEN-1:0] data;
    logic            err;
  } kun_io_replay_t;

endpackage
