# =============================================================================
# policy.S
# Register-only loop for the adaptive checkpoint distance
# =============================================================================

        .equ    ROUNDS, 112

# Eight register-only instructions per round, so that only the distance
# trigger places boundaries until the result stores at the end
        .text
        .globl  main
main:
        li      t0, ROUNDS
        li      a1, 1
        li      a2, 2
        li      a3, 3
        li      a4, 4
        .globl  policy_loop
policy_loop:
        addi    a1, a1, 3
        xor     a2, a2, a1
        slli    a3, a1, 2
        add     a4, a4, a3
        sub     a5, a4, a2
        andi    a6, a5, 0xff
        addi    t0, t0, -1
        bnez    t0, policy_loop
        li      a0, 0
        ret
