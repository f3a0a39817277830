# Store buffering with a fence: we write x and read y, the second hart writes y and reads x. Both
# reads missing the other's write is forbidden

#define ITERATIONS 200

        .text
        .globl  main
main:
        la      a0, litmus_x
        la      a1, litmus_y
        li      a2, ITERATIONS
1:      sd      a2, 0(a0)
        fence   rw, rw
        ld      t0, 0(a1)
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

#include "litmus.inc"
