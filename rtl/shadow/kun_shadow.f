// =============================================================================
// kun_shadow.f
// Shadow file list
// =============================================================================

rtl/shadow/kun_shadow_array.sv
rtl/shadow/kun_shadow.sv
