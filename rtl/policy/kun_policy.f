// =============================================================================
// kun_policy.f
// Policy file list
// =============================================================================

rtl/policy/kun_policy_count.sv
rtl/policy/kun_policy_distance.sv
rtl/policy/kun_policy.sv
