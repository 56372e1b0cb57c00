# =============================================================================
# csr.S
# CSR reads and writes in every instruction form
# =============================================================================

        .text
        .globl  main
main:
        la      a5, csr_out
        li      a0, 0

# -----------------------------------------------------------------------------
# Register forms on mscratch
# -----------------------------------------------------------------------------
        li      t0, 0x1234
        csrrw   t1, mscratch, t0
        sd      t1, 0(a5)
        li      t0, 0xF0
        csrrs   t1, mscratch, t0
        sd      t1, 8(a5)
        li      t0, 0x0F00
        csrrc   t1, mscratch, t0
        sd      t1, 16(a5)
        csrr    t1, mscratch
        sd      t1, 24(a5)
        li      t2, 0x10F4
        li      a0, 1
        bne     t1, t2, fail

# -----------------------------------------------------------------------------
# Immediate forms, and set or clear with x0 (a read only)
# -----------------------------------------------------------------------------
        csrrwi  t1, mscratch, 21
        csrrsi  t1, mscratch, 8
        csrrci  t1, mscratch, 1
        csrrs   t1, mscratch, zero
        sd      t1, 32(a5)
        li      t2, 28
        li      a0, 2
        bne     t1, t2, fail

# -----------------------------------------------------------------------------
# Trap CSRs written directly
# -----------------------------------------------------------------------------
        li      t0, 0x80001000
        csrw    mepc, t0
        csrr    t1, mepc
        li      a0, 3
        bne     t0, t1, fail
        csrwi   mcause, 7
        csrr    t1, mcause
        sd      t1, 40(a5)
        li      t0, 0x5555
        csrw    mtval, t0
        csrw    sscratch, t0
        csrr    t1, sscratch
        li      a0, 4
        bne     t0, t1, fail
        csrw    mepc, zero
        csrw    mcause, zero
        csrw    mtval, zero

# -----------------------------------------------------------------------------
# Read-only and counter CSRs
# -----------------------------------------------------------------------------
        csrr    t1, misa
        sd      t1, 48(a5)
        li      a0, 5
        bgez    t1, fail
        csrr    t1, mhartid
        sd      t1, 56(a5)
        csrr    t1, mcycle
        csrr    t2, minstret
        sd      t2, 64(a5)

# -----------------------------------------------------------------------------
# mstatus bits and fcsr through the CSR instructions
# -----------------------------------------------------------------------------
        li      t0, 0x80
        csrs    mstatus, t0
        csrr    t1, mstatus
        sd      t1, 72(a5)
        csrc    mstatus, t0
        csrwi   frm, 3
        csrwi   fflags, 0x11
        csrr    t1, fcsr
        sd      t1, 80(a5)
        li      t2, 0x71
        li      a0, 6
        bne     t1, t2, fail
        csrw    fcsr, zero
        csrw    mscratch, zero
        csrw    sscratch, zero
        li      a0, 0
fail:
        ret

        .data
        .align  3
csr_out:
        .zero   96
