// =============================================================================
// kun_signature.f
// Signature unit file list
// =============================================================================

rtl/pkg/kun_signature_pkg.sv
rtl/signature/kun_sig_engine.sv
rtl/signature/kun_signature.sv
