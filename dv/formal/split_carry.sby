# =============================================================================
# split_carry.sby
# Split-carry counters of the mirror and signature
# =============================================================================

[options]
# A run that outlasts this many seconds ends as a time-out and fails
timeout 3000
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kun_carry_formal --unroll-limit=1000000 kun_pkg.sv kun_signature_pkg.sv kun_fifo.sv kun_ckpt_mirror.sv kun_sig_engine.sv kun_carry_formal.sv
prep -top kun_carry_formal
async2sync

[files]
# Paths are relative to the repository root, where sby is started
rtl/pkg/kun_pkg.sv
rtl/pkg/kun_signature_pkg.sv
rtl/lib/kun_assert.svh
rtl/lib/kun_fifo.sv
rtl/checkpoint/kun_ckpt_mirror.sv
rtl/signature/kun_sig_engine.sv
dv/formal/kun_carry_formal.sv
