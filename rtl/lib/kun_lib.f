// =============================================================================
// kun_lib.f
// Shared library file list
// =============================================================================

+incdir+rtl/lib
rtl/pkg/kun_pkg.sv
rtl/lib/kun_ecc_pkg.sv
rtl/lib/kun_secded72_enc.sv
rtl/lib/kun_secded72_dec.sv
rtl/lib/kun_sb_lane_enc.sv
rtl/lib/kun_sb_lane_dec.sv
rtl/lib/kun_sb_addr_enc.sv
rtl/lib/kun_sb_addr_dec.sv
rtl/lib/kun_sb_addr_match.sv
rtl/lib/kun_fifo.sv
rtl/lib/kun_axi_slice.sv
rtl/lib/kun_sram.sv
rtl/lib/kun_clock_gate.sv
rtl/lib/kun_sync.sv
rtl/lib/kun_reset_sync.sv
