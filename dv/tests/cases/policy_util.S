# =============================================================================
# policy_util.S
# Store burst ahead of a register-only loop
# =============================================================================

        .equ    STORES, 80
        .equ    ROUNDS, 100

        .text
        .globl  main
main:
        la      t1, burst
        li      t2, 0x5a5a
        .globl  burst_first
burst_first:
        .set    word, 0
        .rept   STORES
        sd      t2, (word * 8)(t1)
        .set    word, word + 1
        .endr
        .globl  burst_end
burst_end:
        li      t0, ROUNDS
        li      a1, 1
        li      a2, 2
        li      a3, 3
        li      a4, 4
util_loop:
        addi    a1, a1, 3
        xor     a2, a2, a1
        slli    a3, a1, 2
        add     a4, a4, a3
        sub     a5, a4, a2
        andi    a6, a5, 0xff
        addi    t0, t0, -1
        bnez    t0, util_loop
        li      a0, 0
        ret

        .data
        .align  6
burst:
        .zero   STORES * 8
