# =============================================================================
# lock_sc.S
# Spin lock taken with LR and SC around a shared counter
# =============================================================================

        .equ    ROUNDS, 4

        .text
        .globl  main
main:
        la      s0, lock_word
        la      s1, lock_count
        li      s2, ROUNDS
        li      s3, 1

# -----------------------------------------------------------------------------
# Acquire: LR until free, SC of 1, again on a failed SC
# -----------------------------------------------------------------------------
        .globl  lock_round
lock_round:
        .globl  lock_lr
lock_lr:
        lr.d    t0, (s0)
        bnez    t0, lock_lr
        .globl  lock_sc
lock_sc:
        sc.d    t1, s3, (s0)
        bnez    t1, lock_lr

# Critical section and release
        ld      t2, (s1)
        addi    t2, t2, 1
        sd      t2, (s1)
        sd      zero, (s0)
        addi    s2, s2, -1
        bnez    s2, lock_round

# Result
        ld      t2, (s1)
        li      t3, ROUNDS
        bne     t2, t3, failed
        li      a0, 0
        ret
failed:
        li      a0, 1
        ret

        .data
        .align  3
        .globl  lock_word
lock_word:
        .dword  0
        .globl  lock_count
lock_count:
        .dword  0
