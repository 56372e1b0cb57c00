# =============================================================================
# reservation.S
# LR and SC to one word around register-only code
# =============================================================================

        .text
        .globl  main
main:
        la      a5, resv_word
        li      s1, 0x55

# -----------------------------------------------------------------------------
# LR, eight register-only instructions, SC to the same word
# -----------------------------------------------------------------------------
        .globl  resv_lr
resv_lr:
        lr.d    t0, (a5)
        addi    t1, t0, 1
        xor     s1, s1, t1
        slli    t2, t1, 3
        add     s1, s1, t2
        addi    t3, t2, -7
        or      s1, s1, t3
        srli    t4, s1, 2
        add     t1, t1, t4
        .globl  resv_sc
resv_sc:
        sc.d    t5, t1, (a5)

# -----------------------------------------------------------------------------
# Register-only tail
# -----------------------------------------------------------------------------
        addi    s2, s1, 9
        xor     s3, s2, s1
        li      a0, 0
        ret

        .data
        .align  3
        .globl  resv_word
resv_word:
        .dword  0x1234
