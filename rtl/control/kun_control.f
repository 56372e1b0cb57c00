// =============================================================================
// kun_control.f
// Control unit file list
// =============================================================================

rtl/control/kun_control_counters.sv
rtl/control/kun_control_errlog.sv
rtl/control/kun_control.sv
