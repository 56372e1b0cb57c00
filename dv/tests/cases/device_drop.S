# =============================================================================
# device_drop.S
# Device stores alone and behind a normal-memory burst
# =============================================================================

        .equ    DEVICE, 0x10000000
        .equ    SPACER, 8

        .macro  delay count
        li      t1, \count
1:      addi    t1, t1, -1
        bnez    t1, 1b
        .endm

# The first device store follows a full fence, so no write is outstanding
# when it drains. The second follows a burst of eight stores into one
# 64-byte block. The spacer lets the burst's stores reach the store buffer
# before the device store is presented. Each device store is read back by a
# device load, which waits for the store's write response.
        .text
        .globl  main
main:
        la      s0, block
        li      s1, DEVICE
        li      s2, 0x0123456789abcdef
        li      t0, 0x5a00

# Normal stores, one per block
        sd      t0, 0(s0)
        addi    t0, t0, 1
        sw      t0, 64 + 4(s0)
        addi    t0, t0, 1
        sh      t0, 128 + 2(s0)
        fence   rw, rw

# Device store with nothing outstanding
        .globl  device_alone
device_alone:
        sd      s2, 0x40(s1)
        ld      a0, 0x40(s1)
        li      a1, 1
        bne     a0, s2, fail

# Burst into block 3, then a device store behind it
        .globl  burst
burst:
        .set    word, 0
        .rept   8
        addi    t0, t0, 1
        sd      t0, (3 * 64 + word * 8)(s0)
        .set    word, word + 1
        .endr
        delay   SPACER
        .globl  device_behind
device_behind:
        sw      t0, 0x84(s1)
        lw      a0, 0x84(s1)
        li      a1, 2
        bne     a0, t0, fail

# Younger store
        sd      t0, 4 * 64(s0)
        li      a0, 0
        ret

fail:
        mv      a0, a1
        ret

        .data
        .align  6
block:
        .zero   5 * 64
