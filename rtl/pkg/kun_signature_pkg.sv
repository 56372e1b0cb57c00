// =============================================================================
// kun_signature_pkg.sv
// Signature records, boundaries and close positions
// =============================================================================

package kun_signature_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Engine records
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  last;
    logic                  store;
    logic [XLEN-1:0]       pc;
    logic [XLEN-1:0]       next_pc;
    logic [INSN_W-1:0]     insn;
    kun_dest_e             dest;
    logic [CSR_ADDR_W-1:0] dest_idx;
    logic [XLEN-1:0]       wdata;
    logic                  trap;
    kun_cause_t            cause;
  } kun_signature_image_t;

  // ---------------------------------------------------------------------------
  // Boundary queue
  // ---------------------------------------------------------------------------

  typedef struct packed {
    kun_epoch_t           epoch;
    logic [RET_CNT_W-1:0] count;
  } kun_signature_bnd_entry_t;

  // ---------------------------------------------------------------------------
  // Close position
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CLOSE_NONE   = 2'd0,
    CLOSE_BEFORE = 2'd1,
    CLOSE_AFTER0 = 2'd2,
    CLOSE_AFTER1 = 2'd3
  } kun_signature_close_e;

  // ---------------------------------------------------------------------------
  // Closed epochs
  // ---------------------------------------------------------------------------

  typedef struct packed {
    kun_epoch_t       epoch;
    logic [CRC_W-1:0] crc;
  } kun_signature_closed_t;

  // Watchdog stamps
  localparam int unsigned STAMP_W = CYCLE_LIMIT_W + 1;

  typedef struct packed {
    kun_signature_closed_t closed;
    logic [STAMP_W-1:0]    due;
  } kun_signature_entry_t;

endpackage
