// =============================================================================
// kun_checkpoint.f
// Checkpoint file list
// =============================================================================

rtl/pkg/kun_ckpt_pkg.sv
rtl/checkpoint/kun_ckpt_banks.sv
rtl/checkpoint/kun_ckpt_restore.sv
rtl/checkpoint/kun_ckpt_mirror.sv
rtl/checkpoint/kun_checkpoint.sv
