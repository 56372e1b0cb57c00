// =============================================================================
// kun_rollback_seq_pkg.sv
// Rollback sequencer states
// =============================================================================

package kun_rollback_seq_pkg;

  // ---------------------------------------------------------------------------
  // Sequence states
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    SEQ_RESET_HALT  = 5'd0,
    SEQ_SPLIT_ACK   = 5'd1,
    SEQ_SPLIT_LOAD  = 5'd2,
    SEQ_RUN_SPLIT   = 5'd3,
    SEQ_ENTRY_HALT  = 5'd4,
    SEQ_ENTRY_DRAIN = 5'd5,
    SEQ_ENTRY_INIT  = 5'd6,
    SEQ_ENTRY_WRITE = 5'd7,
    SEQ_ENTRY_INV   = 5'd8,
    SEQ_RUN_LOCK    = 5'd9,
    SEQ_EXIT_CLOSE  = 5'd10,
    SEQ_EXIT_HALT   = 5'd11,
    SEQ_EXIT_DRAIN  = 5'd12,
    SEQ_EXIT_LOAD   = 5'd13,
    SEQ_ESCALATED   = 5'd14,
    SEQ_RB_QUIESCE  = 5'd15,
    SEQ_RB_LOAD     = 5'd16,
    SEQ_RB_RESTORE  = 5'd17
  } kun_rollback_seq_state_e;

endpackage
