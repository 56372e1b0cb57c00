// =============================================================================
// kun_rollback_seq.f
// Rollback sequencer file list
// =============================================================================

rtl/pkg/kun_rollback_seq_pkg.sv
rtl/rollback_seq/kun_rollback_seq_timer.sv
rtl/rollback_seq/kun_rollback_seq_retry.sv
rtl/rollback_seq/kun_rollback_seq_settle.sv
rtl/rollback_seq/kun_rollback_seq_port.sv
rtl/rollback_seq/kun_rollback_seq.sv
