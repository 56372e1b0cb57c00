// =============================================================================
// kun_clk_tb.vlt
// Forceable reset synchronizer flops for the clock tests
// =============================================================================

`verilator_config

// The short-pulse test holds these flops to model a pulse they miss
forceable -module "kun_reset_sync" -var "meta_q"
forceable -module "kun_reset_sync" -var "sync_q"
