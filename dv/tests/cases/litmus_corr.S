# Read-read coherence: two reads of x in a row must not see its writes in reverse order

#define ITERATIONS 600

        .text
        .globl  main
main:
        la      a0, litmus_x
        li      a2, ITERATIONS
1:      ld      t0, 0(a0)
        ld      t1, 0(a0)
        lw      t2, 4(a0)
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

#include "litmus.inc"
