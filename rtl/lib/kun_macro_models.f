// =============================================================================
// kun_macro_models.f
// Simulation models of the ASAP7 RAM macros
// =============================================================================

// For simulation with KUN_SRAM_MACRO defined, never for synthesis
rtl/lib/macros/fakeram7_128x64.sv
rtl/lib/macros/fakeram7_256x32.sv
