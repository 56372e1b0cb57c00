// =============================================================================
// kun_compare.f
// Compare unit file list
// =============================================================================

rtl/pkg/kun_compare_pkg.sv
rtl/compare/kun_compare.sv
