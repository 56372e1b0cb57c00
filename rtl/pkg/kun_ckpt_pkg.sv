// =============================================================================
// kun_ckpt_pkg.sv
// Checkpoint restore walk states and words
// =============================================================================

package kun_ckpt_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Restore walk
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WALK_IDLE   = 2'd0,
    WALK_SELECT = 2'd1,
    WALK_WAIT   = 2'd2,
    WALK_RUN    = 2'd3
  } kun_ckpt_walk_state_e;

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    valid;
    logic [SHADOW_IDX_W-1:0] idx;
    logic                    undo;
    logic [ECC_CODE_W-1:0]   code;
  } kun_ckpt_word_t;

endpackage
