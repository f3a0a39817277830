# Load buffering: we read x and write y from it, the second hart reads y and then writes x. Each
# read seeing the other's later write is forbidden

#define ITERATIONS 600

        .text
        .globl  main
main:
        la      a0, litmus_x
        la      a1, litmus_y
        li      a2, ITERATIONS
1:      ld      t0, 0(a0)
        add     t1, t0, a2
        sd      t1, 0(a1)
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

#include "litmus.inc"
