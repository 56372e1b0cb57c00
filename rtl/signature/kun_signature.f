// =============================================================================
// kun_signature.f
// Signature unit file list
// =============================================================================

rtl/signature/kun_sig_engine.sv
rtl/signature/kun_signature.sv
