// =============================================================================
// kun_dcls.f
// Whole-design file list
// =============================================================================

-f rtl/lib/kun_lib.f
-f rtl/bus/kun_bus.f
-f rtl/control/kun_control.f
-f rtl/ingress/kun_ingress.f
-f rtl/compare/kun_compare.f
-f rtl/signature/kun_signature.f
-f rtl/policy/kun_policy.f
-f rtl/shadow/kun_shadow.f
-f rtl/checkpoint/kun_checkpoint.f
-f rtl/store_buffer/kun_store_buffer.f
-f rtl/io/kun_io.f
-f rtl/rollback_seq/kun_rollback_seq.f
rtl/top/kun_dcls_top.sv
