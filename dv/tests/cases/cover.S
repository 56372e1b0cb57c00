# =============================================================================
# cover.S
# Store runs, forwarded loads, SC failures and an interrupt
# =============================================================================

        .equ    DELAY, 100
        .equ    SPACER, 50
        .equ    SSIP, 2
        .equ    MSTATUS_MIE, 8

# Stores count ascending words from the start of block number block of
# runs, each with its own value
        .macro  store_run count, block
        .set    word, 0
        .rept   \count
        sd      s1, (\block * 64 + word * 8)(s0)
        addi    s1, s1, 1
        .set    word, word + 1
        .endr
        .endm

        .macro  delay count
        li      t1, \count
1:      addi    t1, t1, -1
        bnez    t1, 1b
        .endm

# A run between two fences. The spacer keeps the run's stores well clear of
# the first fence, and the delay lets the run drain before the second one
# when a trigger other than the fence closes its epoch.
        .macro  fenced_run count, block
        delay   SPACER
        .globl  run\count\()_store
run\count\()_store:
        store_run \count, \block
        delay   DELAY
        .globl  run\count\()_fence
run\count\()_fence:
        fence   w, w
        .endm

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 8(sp)

# -----------------------------------------------------------------------------
# Runs of 1 to 8 stores, each in its own 64-byte block
# -----------------------------------------------------------------------------
        la      s0, runs
        li      s1, 0x5a00
        fence   rw, rw
        fenced_run 1, 0
        fenced_run 2, 1
        fenced_run 3, 2
        fenced_run 4, 3
        fenced_run 5, 4
        fenced_run 6, 5
        fenced_run 7, 6
        fenced_run 8, 7

# -----------------------------------------------------------------------------
# Loads answered from buffered stores
# -----------------------------------------------------------------------------
        la      s2, forward
        li      t0, 0x1122334455667788
        sd      t0, 0(s2)
        .globl  load_full
load_full:
        ld      t1, 0(s2)
        li      a0, 1
        bne     t1, t0, done

        li      t2, 0xa1
        sb      t2, 8(s2)
        li      t2, 0xb2
        sb      t2, 9(s2)
        li      t2, 0xc3d4
        sh      t2, 10(s2)
        li      t2, 0x01020304
        sw      t2, 12(s2)
        .globl  load_merged
load_merged:
        ld      t3, 8(s2)
        li      t4, 0x01020304c3d4b2a1
        li      a0, 2
        bne     t3, t4, done

        li      t2, 0x5a
        sb      t2, 16(s2)
        li      t2, 0x6b
        sb      t2, 18(s2)
        .globl  load_partial
load_partial:
        ld      t3, 16(s2)
        li      t4, 0x17161514136b115a
        li      a0, 3
        bne     t3, t4, done
        fence   rw, rw

# -----------------------------------------------------------------------------
# SC after a successful SC, on another address, and after a failed SC
# -----------------------------------------------------------------------------
        la      s3, reserve
        addi    s4, s3, 8
        lr.d    t0, (s3)
        addi    t0, t0, 1
        .globl  sc_first
sc_first:
        sc.d    t1, t0, (s3)
        li      a0, 4
        bnez    t1, done
        .globl  sc_again
sc_again:
        sc.d    t2, t0, (s3)
        li      a0, 5
        beqz    t2, done
        lr.d    t0, (s3)
        .globl  sc_other
sc_other:
        sc.d    t3, t0, (s4)
        li      a0, 6
        beqz    t3, done
        .globl  sc_lost
sc_lost:
        sc.d    t3, t0, (s3)
        li      a0, 7
        beqz    t3, done
        ld      t4, 0(s3)
        ld      t5, 8(s3)
        li      t6, 0x101
        li      a0, 8
        bne     t4, t6, done
        li      t6, 0x200
        bne     t5, t6, done

# -----------------------------------------------------------------------------
# Supervisor software interrupt taken in machine mode after a store
# -----------------------------------------------------------------------------
        la      t0, cover_isr
        csrw    mtvec, t0
        li      t0, SSIP
        csrs    mie, t0
        la      s5, irq_word
        fence   rw, rw
        delay   SPACER
        .globl  irq_store
irq_store:
        sd      s1, 0(s5)
        csrs    mip, t0
        csrsi   mstatus, MSTATUS_MIE
        delay   DELAY
        .globl  irq_fence
irq_fence:
        fence   w, w
        csrci   mstatus, MSTATUS_MIE
        csrc    mie, t0
        la      t0, kun_trap_entry
        csrw    mtvec, t0
        la      t0, irq_count
        ld      t1, 0(t0)
        li      a0, 9
        li      t2, 1
        bne     t1, t2, done

# -----------------------------------------------------------------------------
# A store read back after eight younger stores
# -----------------------------------------------------------------------------
        la      s6, ecc_word
        la      s8, ecc_block
        li      s7, 0x0123456789abcdef
        fence   rw, rw
        .globl  ecc_store
ecc_store:
        sd      s7, 0(s6)
        nop
        nop
        nop
        nop
        nop
        nop
        sd      s1, 0(s8)
        sd      s1, 8(s8)
        sd      s1, 16(s8)
        sd      s1, 24(s8)
        sd      s1, 32(s8)
        sd      s1, 40(s8)
        sd      s1, 48(s8)
        sd      s1, 56(s8)
        .globl  ecc_load
ecc_load:
        ld      t0, 0(s6)
        li      a0, 10
        bne     t0, s7, done
        fence   rw, rw

# -----------------------------------------------------------------------------
# Stores left in the last epoch
# -----------------------------------------------------------------------------
        la      t0, tail_words
        .globl  tail_store
tail_store:
        sd      s1, 0(t0)
        sd      s7, 8(t0)
        li      a0, 0
done:
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

# The interrupt handler clears the pending bit and counts the interrupt. It
# uses t1 and t2 only, which the code around the interrupt does not hold.
        .align  2
cover_isr:
        csrc    mip, t0
        la      t1, irq_count
        ld      t2, 0(t1)
        addi    t2, t2, 1
        sd      t2, 0(t1)
        mret

# -----------------------------------------------------------------------------
# Data, kept out of BSS so that start-up clears none of it
# -----------------------------------------------------------------------------
        .data
        .align  6
runs:
        .zero   512
forward:
        .dword  0x0706050403020100, 0x0f0e0d0c0b0a0908, 0x1716151413121110
reserve:
        .dword  0x100, 0x200
irq_word:
        .dword  0
irq_count:
        .dword  0
tail_words:
        .dword  0, 0
        .align  6
ecc_word:
        .dword  0
        .align  6
ecc_block:
        .zero   64
