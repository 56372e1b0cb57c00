# =============================================================================
# drain_epochs.S
# Drain points after a boundary and behind retired instructions
# =============================================================================

        .equ    ROUNDS, 4
        .equ    DEVICE, 0x10000000

# A drain point closes the epoch again once it completes, so the next
# instruction starts an empty epoch. Behind a FENCE.I the core fetches the
# next line again before it can present anything, and in that time the
# FENCE.I's own epoch verifies. A drain point there finds the open epoch
# empty and every older epoch verified. Straight behind another drain point
# it finds the open epoch empty but the older one still verifying, and
# behind ALU instructions and stores it finds them in the open epoch.
        .text
        .globl  main
main:
        li      s0, ROUNDS
        li      s1, DEVICE
        la      t3, words
        addi    t6, t3, 8
        li      t2, 3
        li      a6, 0

round:
# -----------------------------------------------------------------------------
# Behind a FENCE.I
# -----------------------------------------------------------------------------
        fence.i
        ld      a1, 0(s1)
        fence.i
        amoadd.d t4, t2, (t3)
        fence.i
        lr.d    a3, (t6)
        sc.d    a4, a3, (t6)

# -----------------------------------------------------------------------------
# Behind another drain point
# -----------------------------------------------------------------------------
        fence   rw, rw
        ld      a1, 8(s1)
        ld      a2, 16(s1)
        amoadd.d t4, t2, (t3)
        amoadd.d t5, t2, (t6)
        lr.d    a3, (t3)
        sc.d    a4, a3, (t3)
        lr.d    a3, (t6)
        ld      a5, 24(s1)
        fence   r, r
        amoadd.d t5, t2, (t6)

# -----------------------------------------------------------------------------
# Behind retired instructions
# -----------------------------------------------------------------------------
        addi    a6, a6, 1
        ld      a1, 32(s1)
        addi    a6, a6, 1
        add     a7, a6, a1
        amoadd.d t4, t2, (t3)
        addi    a6, a6, 1
        lr.d    a3, (t6)
        sc.d    a4, a3, (t6)
        sd      a6, 16(t3)
        ld      a2, 40(s1)
        sd      a6, 24(t3)
        amoadd.d t5, t2, (t6)
        sd      a6, 32(t3)
        lr.d    a3, (t3)
        sc.d    a4, a3, (t3)
        sd      a6, 48(s1)
        ld      a2, 48(s1)

        addi    s0, s0, -1
        bnez    s0, round
        li      a0, 0
        ret

        .data
        .align  6
words:
        .zero   64
