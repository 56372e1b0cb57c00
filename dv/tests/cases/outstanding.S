# =============================================================================
# outstanding.S
# Back-to-back loads, stores and line hops
# =============================================================================

        .equ    LOADS, 16
        .equ    STORES, 40
        .equ    HOPS, 8

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 8(sp)

# -----------------------------------------------------------------------------
# Loads of distinct words, with no store in front of them
# -----------------------------------------------------------------------------
        la      a1, source
        li      a0, 0
        .set    word, 0
        .rept   LOADS
        ld      t0, (word * 8)(a1)
        add     a0, a0, t0
        .set    word, word + 1
        .endr
        li      t1, LOADS * (LOADS - 1) / 2
        bne     a0, t1, failed

# -----------------------------------------------------------------------------
# Stores to distinct words
# -----------------------------------------------------------------------------
        la      a2, sink
        .set    word, 0
        .rept   STORES
        sd      a0, (word * 8)(a2)
        .set    word, word + 1
        .endr

# -----------------------------------------------------------------------------
# A jump into each of the next lines
# -----------------------------------------------------------------------------
        j       1f
        .rept   HOPS
        .balign 64
1:      j       1f
        .endr
        .balign 64
1:
        fence   rw, rw
        li      a0, 0
        j       finish
failed:
        li      a0, 1
finish:
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

        .data
        .align  6
source:
        .set    value, 0
        .rept   LOADS
        .dword  value
        .set    value, value + 1
        .endr
        .align  6
sink:
        .zero   STORES * 8
