# An LR/SC increment at the ROB head and two younger loads of its line, each under its own colour

#include "colour.inc"

#define ROUNDS 128

        .text
        .globl  main
main:
        li      s0, 0
        li      s1, 0
1:      LINE_OF a2, s1
        COLOURS s1
        add     a3, a2, t4
        add     a4, a2, t5
        add     a5, a2, t6
        andi    a6, s1, 16

        # The loads follow the SC, so the LR/SC loop stays constrained
2:      lr.d    t0, (a3)
        addi    t0, t0, 7
        sc.d    t3, t0, (a3)
        bnez    t3, 2b
        bnez    a6, 12f
        ld      t1, 8(a4)
        ld      t2, 16(a5)
        j       3f

12:     addi    t3, t0, 1
        addi    t3, t3, 2
        addi    t3, t3, 3
        addi    t3, t3, 4
        ld      t1, 8(a4)
        ld      t2, 16(a5)

3:      add     s0, s0, t0
        add     s0, s0, t1
        add     s0, s0, t2
        END_ROUNDS ROUNDS, 0

        ALIAS_AREA ROUNDS / 64
