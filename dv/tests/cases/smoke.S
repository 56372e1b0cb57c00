# =============================================================================
# smoke.S
# Short bring-up program: ALU, one store and one load
# =============================================================================

        .text
        .globl  main
main:
        li      t0, 5
        li      t1, 7
        add     t2, t0, t1
        la      t3, smoke_data
        sd      t2, 0(t3)
        ld      t4, 0(t3)
        li      a0, 0
        beq     t4, t2, 1f
        li      a0, 1
1:      ret

        .data
        .align  3
smoke_data:
        .dword  0
