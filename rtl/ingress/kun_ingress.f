// =============================================================================
// kun_ingress.f
// Ingress file list
// =============================================================================

rtl/pkg/kun_ingress_pkg.sv
rtl/ingress/kun_skew_line.sv
rtl/ingress/kun_ingress_format.sv
rtl/ingress/kun_ingress.sv
