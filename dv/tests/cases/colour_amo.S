# An AMO at the ROB head and two younger loads of its line, each of the three under its own colour.
# Each round takes a new line, and the variant of the round moves the loads against the AMO

#include "colour.inc"

#define ROUNDS 128

        .text
        .globl  main
main:
        li      s0, 0
        li      s1, 0
        la      s4, cold_area
1:      LINE_OF a2, s1
        COLOURS s1
        add     a3, a2, t4
        add     a4, a2, t5
        add     a5, a2, t6
        addi    a1, s1, 5
        srli    t0, s1, 4
        andi    t0, t0, 3
        li      t1, 1
        beq     t0, t1, 11f
        li      t1, 2
        beq     t0, t1, 12f
        li      t1, 3
        beq     t0, t1, 13f

        amoadd.d t0, a1, (a3)
        ld      t1, 8(a4)
        ld      t2, 16(a5)
        j       2f

        # An older miss keeps the AMO from the head while the loads issue
11:     slli    t1, s1, 6
        add     t1, t1, s4
        ld      t3, 0(t1)
        amoadd.d t0, a1, (a3)
        ld      t1, 8(a4)
        ld      t2, 16(a5)
        add     s0, s0, t3
        j       2f

12:     amoadd.d t0, a1, (a3)
        addi    t3, a1, 1
        addi    t3, t3, 2
        addi    t3, t3, 3
        addi    t3, t3, 4
        ld      t1, 8(a4)
        ld      t2, 16(a5)
        j       2f

13:     amoadd.d t0, a1, (a3)
        ld      t1, 8(a4)
        addi    t3, a1, 1
        addi    t3, t3, 2
        addi    t3, t3, 3
        ld      t2, 16(a5)

2:      add     s0, s0, t0
        add     s0, s0, t1
        add     s0, s0, t2
        END_ROUNDS ROUNDS, 0

        ALIAS_AREA ROUNDS / 64

        .bss
        .balign 64
cold_area:
        .space  ROUNDS * 64
