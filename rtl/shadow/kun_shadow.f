// =============================================================================
// kun_shadow.f
// Shadow file list
// =============================================================================

rtl/shadow/kun_shadow.sv
