# Message passing: the second hart writes x (data) and then y (flag); we read y and then x with no
# fence, so any pair of values is legal

#define ITERATIONS 600

        .text
        .globl  main
main:
        la      a0, litmus_y
        la      a1, litmus_x
        li      a2, ITERATIONS
1:      ld      t0, 0(a0)
        ld      t1, 0(a1)
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

#include "litmus.inc"
