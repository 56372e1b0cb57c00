// =============================================================================
// kun_store_buffer.f
// Store buffer file list
// =============================================================================

rtl/pkg/kun_sb_pkg.sv
rtl/store_buffer/kun_sb_epoch.sv
rtl/store_buffer/kun_sb_forward.sv
rtl/store_buffer/kun_sb_lookup.sv
rtl/store_buffer/kun_sb_drain.sv
rtl/store_buffer/kun_sb_wait.sv
rtl/store_buffer/kun_store_buffer.sv
