# =============================================================================
# crt0.S
# Start-up code, trap entry and HTIF exit
# =============================================================================

        .section .text.init, "ax"
        .globl  _start
_start:
# -----------------------------------------------------------------------------
# Clear the integer registers
# -----------------------------------------------------------------------------
        li      x1, 0
        li      x2, 0
        li      x3, 0
        li      x4, 0
        li      x5, 0
        li      x6, 0
        li      x7, 0
        li      x8, 0
        li      x9, 0
        li      x10, 0
        li      x11, 0
        li      x12, 0
        li      x13, 0
        li      x14, 0
        li      x15, 0
        li      x16, 0
        li      x17, 0
        li      x18, 0
        li      x19, 0
        li      x20, 0
        li      x21, 0
        li      x22, 0
        li      x23, 0
        li      x24, 0
        li      x25, 0
        li      x26, 0
        li      x27, 0
        li      x28, 0
        li      x29, 0
        li      x30, 0
        li      x31, 0

# -----------------------------------------------------------------------------
# Trap vector, FP unit on, stack
# -----------------------------------------------------------------------------
        la      t0, kun_trap_entry
        csrw    mtvec, t0
        li      t0, 0x6000
        csrs    mstatus, t0
        csrwi   fcsr, 0
        li      t0, 0
        la      sp, __stack_top
        .option push
        .option norelax
        la      gp, __global_pointer$
        .option pop

# -----------------------------------------------------------------------------
# Clear BSS
# -----------------------------------------------------------------------------
        la      t0, __bss_start
        la      t1, __bss_end
1:      bgeu    t0, t1, 2f
        sd      zero, 0(t0)
        addi    t0, t0, 8
        j       1b
2:      li      t1, 0

# -----------------------------------------------------------------------------
# Run the test and report
# -----------------------------------------------------------------------------
        call    main
        .globl  kun_exit
kun_exit:
        la      t0, kun_result
        sd      a0, 0(t0)
        slli    a0, a0, 1
        ori     a0, a0, 1
        la      t0, tohost
        sd      a0, 0(t0)
3:      j       3b

# -----------------------------------------------------------------------------
# Trap entry: save every register, call kun_trap, return to the address it gives
# -----------------------------------------------------------------------------
        .align  6
        .globl  kun_trap_entry
kun_trap_entry:
        addi    sp, sp, -256
        sd      x1, 8(sp)
        sd      x3, 24(sp)
        sd      x4, 32(sp)
        sd      x5, 40(sp)
        sd      x6, 48(sp)
        sd      x7, 56(sp)
        sd      x8, 64(sp)
        sd      x9, 72(sp)
        sd      x10, 80(sp)
        sd      x11, 88(sp)
        sd      x12, 96(sp)
        sd      x13, 104(sp)
        sd      x14, 112(sp)
        sd      x15, 120(sp)
        sd      x16, 128(sp)
        sd      x17, 136(sp)
        sd      x18, 144(sp)
        sd      x19, 152(sp)
        sd      x20, 160(sp)
        sd      x21, 168(sp)
        sd      x22, 176(sp)
        sd      x23, 184(sp)
        sd      x24, 192(sp)
        sd      x25, 200(sp)
        sd      x26, 208(sp)
        sd      x27, 216(sp)
        sd      x28, 224(sp)
        sd      x29, 232(sp)
        sd      x30, 240(sp)
        sd      x31, 248(sp)
        csrr    a0, mcause
        csrr    a1, mepc
        csrr    a2, mtval
        call    kun_trap
        csrw    mepc, a0
        ld      x1, 8(sp)
        ld      x3, 24(sp)
        ld      x4, 32(sp)
        ld      x5, 40(sp)
        ld      x6, 48(sp)
        ld      x7, 56(sp)
        ld      x8, 64(sp)
        ld      x9, 72(sp)
        ld      x10, 80(sp)
        ld      x11, 88(sp)
        ld      x12, 96(sp)
        ld      x13, 104(sp)
        ld      x14, 112(sp)
        ld      x15, 120(sp)
        ld      x16, 128(sp)
        ld      x17, 136(sp)
        ld      x18, 144(sp)
        ld      x19, 152(sp)
        ld      x20, 160(sp)
        ld      x21, 168(sp)
        ld      x22, 176(sp)
        ld      x23, 184(sp)
        ld      x24, 192(sp)
        ld      x25, 200(sp)
        ld      x26, 208(sp)
        ld      x27, 216(sp)
        ld      x28, 224(sp)
        ld      x29, 232(sp)
        ld      x30, 240(sp)
        ld      x31, 248(sp)
        addi    sp, sp, 256
        mret

# -----------------------------------------------------------------------------
# Default trap handler: log the trap and skip the instruction
# -----------------------------------------------------------------------------
        .weak   kun_trap
kun_trap:
        la      t0, kun_trap_count
        ld      t1, 0(t0)
        addi    t1, t1, 1
        sd      t1, 0(t0)
        lhu     t1, 0(a1)
        andi    t1, t1, 3
        li      t2, 3
        addi    a0, a1, 2
        bne     t1, t2, 4f
        addi    a0, a1, 4
4:      ret

# -----------------------------------------------------------------------------
# Results and HTIF mailbox
# -----------------------------------------------------------------------------
        .data
        .align  3
        .globl  kun_result
kun_result:
        .dword  0
        .globl  kun_trap_count
kun_trap_count:
        .dword  0

        .section .tohost, "aw", @progbits
        .align  6
        .globl  tohost
tohost:
        .dword  0
        .align  6
        .globl  fromhost
fromhost:
        .dword  0
