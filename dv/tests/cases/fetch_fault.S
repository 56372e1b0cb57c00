# =============================================================================
# fetch_fault.S
# Instruction access fault from a jump outside memory
# =============================================================================

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        la      t0, fetch_trap
        csrw    mtvec, t0
        la      s1, resume
        li      t0, 0x40000000
        jr      t0
resume:
        la      t0, kun_trap_entry
        csrw    mtvec, t0
        la      t0, fetch_out
        ld      t1, 0(t0)
        li      a0, 1
        li      t2, 1
        bne     t1, t2, 1f
        ld      t1, 8(t0)
        li      a0, 2
        li      t2, 0x40000000
        bne     t1, t2, 1f
        li      a0, 0
1:      ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

# -----------------------------------------------------------------------------
# Handler: keep cause and tval, return to the resume point
# -----------------------------------------------------------------------------
        .align  6
fetch_trap:
        la      t0, fetch_out
        csrr    t1, mcause
        sd      t1, 0(t0)
        csrr    t1, mtval
        sd      t1, 8(t0)
        csrw    mepc, s1
        mret

        .data
        .align  3
fetch_out:
        .dword  0, 0
