// =============================================================================
// kun_rollback_seq.f
// Rollback sequencer file list
// =============================================================================

rtl/pkg/kun_rollback_seq_pkg.sv
rtl/rollback_seq/kun_rollback_seq.sv
