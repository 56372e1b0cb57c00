# =============================================================================
# load_burst.S
# Blocks of eight back-to-back loads
# =============================================================================

        .equ    BLOCKS, 16
        .equ    BLOCK, 64

# Each block loads the eight words of one 64-byte line into eight
# registers, so the core has all eight load IDs outstanding at once, and
# then stores their sum. The next block's loads follow that store.
        .text
        .globl  main
main:
        la      a1, table
        la      a2, sums
        li      a3, BLOCKS
        .globl  burst_block
burst_block:
        ld      t0, 0(a1)
        ld      t1, 8(a1)
        ld      t2, 16(a1)
        ld      t3, 24(a1)
        ld      t4, 32(a1)
        ld      t5, 40(a1)
        ld      t6, 48(a1)
        ld      a4, 56(a1)
        add     t0, t0, t1
        add     t2, t2, t3
        add     t4, t4, t5
        add     t6, t6, a4
        add     t0, t0, t2
        add     t4, t4, t6
        add     t0, t0, t4
        sd      t0, 0(a2)
        addi    a1, a1, BLOCK
        addi    a2, a2, 8
        addi    a3, a3, -1
        bnez    a3, burst_block

# Sum of the block sums against the table's total
        la      a2, sums
        li      a3, BLOCKS
        li      a5, 0
1:      ld      t0, 0(a2)
        add     a5, a5, t0
        addi    a2, a2, 8
        addi    a3, a3, -1
        bnez    a3, 1b
        li      t1, BLOCKS * 8 * (BLOCKS * 8 - 1) / 2
        li      a0, 0
        beq     a5, t1, 2f
        li      a0, 1
2:      ret

        .data
        .align  6
table:
        .set    value, 0
        .rept   BLOCKS * 8
        .dword  value
        .set    value, value + 1
        .endr
        .align  6
sums:
        .zero   BLOCKS * 8
