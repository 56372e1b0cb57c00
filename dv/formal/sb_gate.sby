# =============================================================================
# sb_gate.sby
# Store gate and in-order drain at four entries
# =============================================================================

[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kun_sb_formal --unroll-limit=1000000 kun_pkg.sv kun_ecc_pkg.sv kun_sb_lane_enc.sv kun_sb_lane_dec.sv kun_sb_addr_enc.sv kun_sb_addr_dec.sv kun_sb_addr_match.sv kun_fifo.sv kun_sb_epoch.sv kun_sb_lookup.sv kun_sb_drain.sv kun_sb_wait.sv kun_store_buffer.sv kun_sb_formal.sv
prep -top kun_sb_formal
async2sync

[files]
# Paths are relative to the repository root, where sby is started
rtl/pkg/kun_pkg.sv
rtl/lib/kun_ecc_pkg.sv
rtl/lib/kun_assert.svh
rtl/lib/kun_sb_lane_enc.sv
rtl/lib/kun_sb_lane_dec.sv
rtl/lib/kun_sb_addr_enc.sv
rtl/lib/kun_sb_addr_dec.sv
rtl/lib/kun_sb_addr_match.sv
rtl/lib/kun_fifo.sv
rtl/store_buffer/kun_sb_epoch.sv
rtl/store_buffer/kun_sb_lookup.sv
rtl/store_buffer/kun_sb_drain.sv
rtl/store_buffer/kun_sb_wait.sv
rtl/store_buffer/kun_store_buffer.sv
dv/formal/kun_sb_formal.sv
