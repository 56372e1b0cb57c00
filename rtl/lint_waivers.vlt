// =============================================================================
// lint_waivers.vlt
// Lint waivers with their reasons
// =============================================================================

`verilator_config

// The package serves every unit, and no single build uses all of its
// parameters and helper functions.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kun_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/kun_pkg.sv"

// Compare takes only the start store count from the rollback target.
lint_off -rule UNUSEDSIGNAL -file "*rtl/compare/kun_compare.sv" -match "*'target_i'*"
