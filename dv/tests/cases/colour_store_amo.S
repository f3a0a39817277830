# A store under one colour, then an AMO to a line of its own and younger loads of the store's line
# under two other colours

#include "colour.inc"

#define ROUNDS 128

        .text
        .globl  main
main:
        li      s0, 0
        li      s1, 0
        la      s4, amo_area
1:      LINE_OF a2, s1
        COLOURS s1
        add     a3, a2, t4
        add     a4, a2, t5
        add     a5, a2, t6
        slli    a6, s1, 6
        add     a6, a6, s4
        addi    a1, s1, 3
        sd      a1, 24(a3)
        amoadd.d t0, a1, (a6)
        ld      t1, 8(a4)
        ld      t2, 16(a5)
        ld      t3, 8(a5)
        ld      a7, 16(a4)
        add     s0, s0, t0
        add     s0, s0, t1
        add     s0, s0, t2
        add     s0, s0, t3
        add     s0, s0, a7
        END_ROUNDS ROUNDS, 24

        ALIAS_AREA ROUNDS / 64

        .data
        .balign 64
amo_area:
        .rept   ROUNDS * 8
        .dword  0x1111
        .endr
