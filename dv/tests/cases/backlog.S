# =============================================================================
# backlog.S
# Store burst, register-only epochs, then spaced stores
# =============================================================================

        .equ    BURST, 72
        .equ    GAP, 40
        .equ    SPACED, 3
        .equ    SPACING, 15
        .equ    TAIL, 16
        .equ    ROUNDS, 40

        .text
        .globl  main
main:
        la      t1, area
        li      t2, 0x5a5a
        li      a1, 1
        li      a2, 2

# Burst that fills the store buffer
        .globl  burst_first
burst_first:
        .set    word, 0
        .rept   BURST
        sd      t2, (word * 8)(t1)
        .set    word, word + 1
        .endr

# Register-only gap
        .globl  gap_first
gap_first:
        .rept   GAP
        addi    a1, a1, 3
        .endr

# One store every SPACING + 1 instructions
        .globl  spaced_first
spaced_first:
        .rept   SPACED
        sd      a1, (word * 8)(t1)
        .set    word, word + 1
        .rept   SPACING
        xor     a2, a2, a1
        .endr
        .endr

# Dense tail that stops retirement while the port is held
        .globl  tail_first
tail_first:
        .rept   TAIL
        sd      a2, (word * 8)(t1)
        .set    word, word + 1
        .endr

        li      t0, ROUNDS
backlog_loop:
        addi    a1, a1, 3
        xor     a2, a2, a1
        slli    a3, a1, 2
        add     a4, a4, a3
        sub     a5, a4, a2
        andi    a6, a5, 0xff
        addi    t0, t0, -1
        bnez    t0, backlog_loop
        li      a0, 0
        ret

        .data
        .align  6
area:
        .zero   (BURST + SPACED + TAIL) * 8
