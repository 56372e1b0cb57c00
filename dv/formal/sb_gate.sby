# =============================================================================
# sb_gate.sby
# Store gate and in-order drain at four entries
# =============================================================================

[tasks]
gate
cover

[options]
# A run that outlasts this many seconds ends as a time-out and fails
timeout 3000
gate: mode prove
gate: depth 1
cover: mode cover
cover: depth 16

[engines]
gate: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top kun_sb_formal --unroll-limit=1000000 kun_pkg.sv kun_ecc_pkg.sv kun_sb_lane_enc.sv kun_sb_lane_dec.sv kun_sb_addr_enc.sv kun_sb_addr_dec.sv kun_sb_addr_match.sv kun_fifo.sv kun_sb_pkg.sv kun_sb_epoch.sv kun_sb_forward.sv kun_sb_lookup.sv kun_sb_drain.sv kun_sb_wait.sv kun_store_buffer.sv kun_sb_formal.sv
prep -top kun_sb_formal
# The proof takes any output of the SEC-DED decoders on the drain path, which
# covers every address, burst join and uncorrectable store they can produce.
cutpoint w:u_store_buffer.u_drain.word w:u_store_buffer.u_drain.addr_double w:u_store_buffer.u_drain.lane_double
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
rtl/pkg/kun_sb_pkg.sv
rtl/store_buffer/kun_sb_epoch.sv
rtl/store_buffer/kun_sb_forward.sv
rtl/store_buffer/kun_sb_lookup.sv
rtl/store_buffer/kun_sb_drain.sv
rtl/store_buffer/kun_sb_wait.sv
rtl/store_buffer/kun_store_buffer.sv
dv/formal/kun_sb_formal.sv
