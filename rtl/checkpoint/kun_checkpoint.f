// =============================================================================
// kun_checkpoint.f
// Checkpoint file list
// =============================================================================

rtl/checkpoint/kun_ckpt_banks.sv
rtl/checkpoint/kun_ckpt_restore.sv
rtl/checkpoint/kun_ckpt_mirror.sv
rtl/checkpoint/kun_checkpoint.sv
