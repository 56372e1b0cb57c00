# =============================================================================
# policy_triggers.S
# One stretch per boundary trigger, each between fences
# =============================================================================

        .equ    DEVICE, 0x10000000
        .equ    SSIP, 2
        .equ    MSTATUS_MIE, 8
        .equ    AGE_ROUNDS, 25

# Register-only instructions that keep boundaries apart. A gap is longer
# than the instructions a core completes between a mismatching epoch's end
# and its halt, so each stretch's fault is found before the next one's step.
        .equ    GAP, 48

        .macro  spacer count
        .rept   \count
        addi    a1, a1, 1
        .endr
        .endm

        .text
        .globl  main
main:
        la      s0, words
        li      s1, DEVICE
        li      t2, 0x77

# -----------------------------------------------------------------------------
# Drain points
# -----------------------------------------------------------------------------
        .globl  fence_first
fence_first:
        fence   rw, rw
        spacer  GAP
        fence   w, w
        .globl  after_fence
after_fence:
        addi    a2, a2, 1
        spacer  GAP
        fence.i
        spacer  GAP

# -----------------------------------------------------------------------------
# Device stores and a device load
# -----------------------------------------------------------------------------
        .globl  device_store
device_store:
        sd      t2, 0(s1)
        spacer  GAP
        sd      t2, 8(s1)
        .globl  after_device
after_device:
        addi    a2, a2, 1
        spacer  GAP
        fence   rw, rw
        spacer  GAP
        .globl  device_load
device_load:
        ld      a3, 0(s1)
        spacer  GAP
        fence   rw, rw
        spacer  4

# -----------------------------------------------------------------------------
# Store threshold of four
# -----------------------------------------------------------------------------
        sd      t2, 0(s0)
        sd      t2, 8(s0)
        sd      t2, 16(s0)
        sd      t2, 24(s0)
        .globl  fifth_store
fifth_store:
        sd      t2, 32(s0)
        sd      t2, 40(s0)
        spacer  12
        fence   rw, rw
        spacer  GAP
        spacer  4

# -----------------------------------------------------------------------------
# Store age: one store, then a loop far longer than STORE_AGE cycles
# -----------------------------------------------------------------------------
        .globl  age_store
age_store:
        sd      t2, 48(s0)
        li      t0, AGE_ROUNDS
1:      addi    a1, a1, 3
        xor     a2, a2, a1
        slli    a3, a1, 2
        add     a4, a4, a3
        sub     a5, a4, a2
        andi    a6, a5, 0xff
        addi    t0, t0, -1
        bnez    t0, 1b
        fence   rw, rw
        spacer  GAP

# -----------------------------------------------------------------------------
# Machine-mode interrupt from the supervisor software pending bit
# -----------------------------------------------------------------------------
        la      t0, policy_isr
        csrw    mtvec, t0
        li      t0, SSIP
        csrs    mie, t0
        csrs    mip, t0
        csrsi   mstatus, MSTATUS_MIE
        spacer  12
        csrci   mstatus, MSTATUS_MIE
        csrc    mie, t0
        fence   rw, rw
        la      t0, kun_trap_entry
        csrw    mtvec, t0
        li      a0, 0
        ret

# The handler clears the pending bit and counts the interrupt with t1 and
# t3 only.
        .align  2
policy_isr:
        csrc    mip, t0
        la      t1, irq_total
        ld      t3, 0(t1)
        addi    t3, t3, 1
        sd      t3, 0(t1)
        mret

        .data
        .align  6
words:
        .zero   64
irq_total:
        .dword  0
