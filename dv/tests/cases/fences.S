# =============================================================================
# fences.S
# FENCE forms and FENCE.I after writing code into RAM
# =============================================================================

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        la      a5, fence_out

# -----------------------------------------------------------------------------
# Stores and loads separated by fences of each kind
# -----------------------------------------------------------------------------
        li      t0, 0x1111
        sd      t0, 0(a5)
        fence   w, w
        li      t0, 0x2222
        sd      t0, 8(a5)
        fence   rw, rw
        ld      t1, 0(a5)
        fence   r, rw
        ld      t2, 8(a5)
        fence   iorw, iorw
        fence.tso
        fence   w, r
        add     t3, t1, t2
        sd      t3, 16(a5)
        li      t4, 0x3333
        li      a0, 1
        bne     t3, t4, done

# -----------------------------------------------------------------------------
# Write "li a0, 42 ; ret" into the patch area, FENCE.I, then run it
# -----------------------------------------------------------------------------
        la      t0, patch_area
        li      t1, 0x02a00513
        sw      t1, 0(t0)
        li      t1, 0x00008067
        sw      t1, 4(t0)
        fence.i
        jalr    t0
        li      t1, 42
        mv      t2, a0
        sd      t2, 24(a5)
        li      a0, 2
        bne     t2, t1, done

# -----------------------------------------------------------------------------
# Patch again with a different constant, so a stale line would show
# -----------------------------------------------------------------------------
        la      t0, patch_area
        li      t1, 0x07b00513
        sw      t1, 0(t0)
        fence.i
        jalr    t0
        li      t1, 123
        mv      t2, a0
        sd      t2, 32(a5)
        li      a0, 3
        bne     t2, t1, done
        li      a0, 0
done:
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

# -----------------------------------------------------------------------------
# Patch area, first run as "li a0, 0 ; ret"
# -----------------------------------------------------------------------------
        .align  6
        .option push
        .option norvc
        .globl  patch_area
patch_area:
        li      a0, 0
        ret
        nop
        nop
        .option pop

        .data
        .align  3
fence_out:
        .zero   40
