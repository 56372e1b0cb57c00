// =============================================================================
// lint_waivers.vlt
// Lint waivers with their reasons
// =============================================================================

`verilator_config

// The package serves every unit, and no single build uses all of its
// parameters and helper functions.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kun_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/kun_pkg.sv"

// Units take only the fields they need from the shared struct inputs, such
// as the configuration, the rollback target or a boundary. Whole unused
// signals are still reported.
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used: '*_i'*"

// Status outputs of library blocks that a unit does not need are left open.
lint_off -rule PINCONNECTEMPTY


// Every load reaching the io unit is a device load, so its device flag is
// implied. The configuration is kept on its port for the device-range checks.
lint_off -rule UNUSEDSIGNAL -file "*rtl/io/kun_io.sv" -match "*'req_device_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/io/kun_io.sv" -match "*'cfg_i'*"

// The check bits of an undo word take 8 of the 32 bits of their macro, so the
// upper read bits are left open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/kun_sram.sv" -match "*'high_rdata'*"
