// =============================================================================
// kun_sb_pkg.sv
// Store buffer load slots, epoch starts and drain records
// =============================================================================

package kun_sb_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Load slots
  // ---------------------------------------------------------------------------

  // A load slot per data identifier
  typedef logic [DATA_ID_W-1:0] kun_sb_slot_t;

  // A load waits for its lookup and its read, which end in either order.
  // Bit 1 marks a pending lookup, bit 0 a pending read and bit 2 a finished
  // load.
  typedef enum logic [2:0] {
    LOAD_IDLE   = 3'b000,
    LOAD_READ   = 3'b001,
    LOAD_LOOKUP = 3'b010,
    LOAD_BUSY   = 3'b011,
    LOAD_DONE   = 3'b100
  } kun_sb_load_state_e;

  // ---------------------------------------------------------------------------
  // Epoch start table
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [STORE_SEQ_W-1:0] seq;
    kun_epoch_t             epoch;
  } kun_sb_start_t;

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------

  // A device store with an uncorrectable written byte keeps its beat only to
  // mark its header for drop.
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  drop;
  } kun_sb_beat_t;

  typedef struct packed {
    logic          drop;
    kun_wr_burst_t burst;
  } kun_sb_header_t;

endpackage
