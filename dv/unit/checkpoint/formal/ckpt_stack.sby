# =============================================================================
# ckpt_stack.sby
# Checkpoint stack invariants at four slots
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top kun_ckpt_formal --unroll-limit=1000000 kun_pkg.sv kun_ecc_pkg.sv kun_secded72_dec.sv kun_fifo.sv kun_sram.sv kun_ckpt_banks.sv kun_ckpt_restore.sv kun_checkpoint.sv kun_ckpt_formal.sv
prep -top kun_ckpt_formal
async2sync

[files]
# Paths are relative to the repository root, where sby is started
rtl/pkg/kun_pkg.sv
rtl/lib/kun_ecc_pkg.sv
rtl/lib/kun_assert.svh
rtl/lib/kun_secded72_dec.sv
rtl/lib/kun_fifo.sv
rtl/lib/kun_sram.sv
rtl/checkpoint/kun_ckpt_banks.sv
rtl/checkpoint/kun_ckpt_restore.sv
rtl/checkpoint/kun_checkpoint.sv
dv/unit/checkpoint/formal/kun_ckpt_formal.sv
