# =============================================================================
# drain_wait.S
# Drain points waiting for the write responses of six stores
# =============================================================================

        .equ    DEVICE, 0x10000000
        .equ    REGS, 0x100
        .equ    BLOCK, 64

# Six stores, then a drain point that must wait for their write responses:
# a device load behind six device stores, and an AMO and an LR on the word
# of the last of six stores into one 64-byte block. Each kind comes twice,
# so a test can time the first and place a fault at the second.
        .macro  device_pair base
        .set    word, 0
        .rept   6
        addi    t0, t0, 1
        sd      t0, (\base + word * 8)(s1)
        .set    word, word + 1
        .endr
        ld      a0, (\base + 5 * 8)(s1)
        bne     a0, t0, failed
        .endm

        .macro  block_stores offset
        .set    word, 0
        .rept   6
        addi    t0, t0, 1
        sd      t0, (\offset + word * 8)(s0)
        .set    word, word + 1
        .endr
        .endm

        .text
        .globl  main
main:
        la      s0, blocks
        li      s1, DEVICE
        li      t0, 0x1100
        li      t1, 3

# Device loads
        .globl  wait_device
wait_device:
        device_pair REGS
        device_pair REGS + BLOCK

# AMOs
        .globl  wait_amo
wait_amo:
        block_stores 0
        addi    a1, s0, 5 * 8
        amoadd.d a0, t1, (a1)
        bne     a0, t0, failed
        block_stores BLOCK
        addi    a1, s0, BLOCK + 5 * 8
        amoadd.d a0, t1, (a1)
        bne     a0, t0, failed

# LRs
        .globl  wait_lr
wait_lr:
        block_stores 2 * BLOCK
        addi    a1, s0, 2 * BLOCK + 5 * 8
        lr.d    a0, (a1)
        bne     a0, t0, failed
        block_stores 3 * BLOCK
        addi    a1, s0, 3 * BLOCK + 5 * 8
        lr.d    a0, (a1)
        bne     a0, t0, failed

        li      a0, 0
        ret
failed:
        li      a0, 1
        ret

        .data
        .align  6
blocks:
        .zero   4 * BLOCK
