# =============================================================================
# rollback_gaps.S
# Atomics, traps and counter writes between fences
# =============================================================================

        .text
        .globl  main
main:
        la      a5, gap_out

# -----------------------------------------------------------------------------
# Stores and a load ahead of the drain points
# -----------------------------------------------------------------------------
        li      t0, 0x100
        sd      t0, 0(a5)
        li      t0, 0x200
        sd      t0, 8(a5)
        li      t0, 0x3333
        sd      t0, 16(a5)
        ld      t1, 16(a5)
        add     s2, t1, t0
        .globl  gap_fence_prior
gap_fence_prior:
        addi    s2, s2, 0x5A
        sd      s2, 56(a5)

# -----------------------------------------------------------------------------
# FENCE, LR/SC pair and AMO
# -----------------------------------------------------------------------------
        .globl  gap_fence
gap_fence:
        fence   rw, rw
        .globl  gap_lr
gap_lr:
        lr.d    t1, (a5)
        addi    t1, t1, 1
        .globl  gap_sc
gap_sc:
        sc.d    t2, t1, (a5)
        li      a0, 1
        bnez    t2, done
        li      t3, 5
        addi    a4, a5, 8
        .globl  gap_amo
gap_amo:
        amoadd.d t4, t3, (a4)
        sd      t4, 24(a5)
        ld      t5, 0(a5)
        ld      t6, 8(a5)
        li      a0, 2
        li      t0, 0x101
        bne     t5, t0, done
        li      a0, 3
        li      t0, 0x205
        bne     t6, t0, done

# -----------------------------------------------------------------------------
# Two traps and writes of minstret and mcycle, alone between two fences
# -----------------------------------------------------------------------------
        la      t0, gap_handler
        csrw    mtvec, t0
        .globl  gap_trap_fence
gap_trap_fence:
        fence   rw, rw
        .globl  gap_ecall
gap_ecall:
        ecall
        .globl  gap_illegal
gap_illegal:
        csrw    mhartid, zero
        li      t0, 1000
        .globl  gap_minstret
gap_minstret:
        csrw    minstret, t0
        li      t0, 1
        slli    t0, t0, 46
        .globl  gap_mcycle
gap_mcycle:
        csrw    mcycle, t0
        csrr    t1, minstret
        sd      t1, 32(a5)
        li      s3, 0x77
        .globl  gap_counter_fault
gap_counter_fault:
        addi    s3, s3, 1
        fence   rw, rw

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
        ld      t2, 40(a5)
        li      a0, 4
        li      t0, 2
        bne     t2, t0, done
        ld      t2, 48(a5)
        li      a0, 5
        li      t0, 2
        bne     t2, t0, done
        li      a0, 6
        li      t0, 1000
        bltu    t1, t0, done
        la      t0, kun_trap_entry
        csrw    mtvec, t0
        li      a0, 0
done:
        ret

# -----------------------------------------------------------------------------
# Trap handler: count the trap, keep its cause, step over the instruction
# -----------------------------------------------------------------------------
        .align  2
gap_handler:
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        la      t6, gap_out
        ld      s11, 40(t6)
        addi    s11, s11, 1
        sd      s11, 40(t6)
        csrr    s11, mcause
        sd      s11, 48(t6)
        mret

        .data
        .align  3
gap_out:
        .zero   64
