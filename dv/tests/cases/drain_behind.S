# =============================================================================
# drain_behind.S
# Store bursts longer than the buffer, each followed by drain points
# =============================================================================

        .equ    STORES, 72
        .equ    ROUNDS, 6
        .equ    STRIDE, 64

# Each store goes to its own 64-byte block, so that every store is written
# alone and each B response frees one buffer entry. A round presents more
# stores than the 64-entry store buffer and the two-entry request queue
# hold, then two AMOs, loads that do not touch their words, a second burst,
# a read-only fence, a device store and load with normal loads behind
# them, and a full fence followed by two more AMOs and loads. So a drain
# point can wait in the request queue behind a store that has no buffer
# entry yet, and the second AMO of a pair at its head while io finishes the
# first, with checkpoint slots free after the fence.
        .text
        .globl  main
main:
        li      s0, ROUNDS
        la      t1, block
        la      t3, counter
        addi    t6, t3, 8
        li      s1, 0x10000000
        li      t2, 0x1234
        .globl  round_first
round_first:
        mv      a7, t1
        .rept   STORES
        sd      t2, 0(a7)
        addi    a7, a7, STRIDE
        .endr
        .globl  round_amo
round_amo:
        amoadd.d t4, t2, (t3)
        amoadd.d t5, t2, (t6)
        ld      a1, 0(t1)
        ld      a2, STRIDE(t1)
        ld      a3, 2 * STRIDE(t1)
        ld      a4, 3 * STRIDE(t1)
        add     a5, a1, a2
        add     a5, a5, a3
        add     a5, a5, a4
        mv      a7, t1
        .rept   STORES
        sd      a5, 8(a7)
        addi    a7, a7, STRIDE
        .endr
        .globl  round_fence
round_fence:
        fence   r, r
        ld      a1, 4 * STRIDE(t1)
        ld      a2, 5 * STRIDE(t1)
        ld      a3, 6 * STRIDE(t1)
        add     t2, t2, a1
        .globl  round_device
round_device:
        sd      t2, 0(s1)
        ld      a6, 8(s1)
        ld      a1, 7 * STRIDE(t1)
        ld      a2, 8 * STRIDE(t1)
        ld      a3, 9 * STRIDE(t1)
        add     t2, t2, a6
        .globl  round_pair
round_pair:
        fence   rw, rw
        amoadd.d t4, t2, (t3)
        amoadd.d t5, t2, (t6)
        ld      a1, 10 * STRIDE(t1)
        ld      a2, 11 * STRIDE(t1)
        ld      a3, 12 * STRIDE(t1)
        ld      a4, 13 * STRIDE(t1)
        add     t2, t2, a4
        addi    s0, s0, -1
        bnez    s0, round_first
        ld      a0, 0(t3)
        sd      a0, 16(t3)
        li      a0, 0
        ret

        .data
        .align  6
block:
        .zero   STORES * STRIDE
        .align  6
counter:
        .dword  0
        .dword  0
        .dword  0
