// =============================================================================
// kun_bus.f
// Bus unit file list
// =============================================================================

rtl/pkg/kun_bus_pkg.sv
rtl/bus/kun_bus_dev_match.sv
rtl/bus/kun_bus_lane_extract.sv
rtl/bus/kun_bus_fetch.sv
rtl/bus/kun_bus_atomic.sv
rtl/bus/kun_bus_split.sv
rtl/bus/kun_bus_wtable.sv
rtl/bus/kun_bus_read.sv
rtl/bus/kun_bus_write.sv
rtl/bus/kun_bus_data.sv
rtl/bus/kun_bus.sv
