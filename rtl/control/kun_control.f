// =============================================================================
// kun_control.f
// Control unit file list
// =============================================================================

rtl/pkg/kun_control_pkg.sv
rtl/control/kun_control_counters.sv
rtl/control/kun_control_errlog.sv
rtl/control/kun_control_regs.sv
rtl/control/kun_control.sv
