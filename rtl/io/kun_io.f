// =============================================================================
// kun_io.f
// IO unit file list
// =============================================================================

rtl/pkg/kun_io_pkg.sv
rtl/io/kun_io.sv
