# Message passing through a pointer: y holds the address of x with a version in its low six bits.
# The read of x depends on the read of y through its address, so it must not see older data than
# the write of x that came before the pointer it used

#define ITERATIONS 600

        .text
        .globl  main
main:
        la      a0, litmus_y
        li      a2, ITERATIONS
1:      ld      t0, 0(a0)
        andi    t2, t0, -64
        ld      t1, 0(t2)
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

        .data
        .balign 64
        .globl  litmus_x
litmus_x:
        .dword  0
        .balign 64
        .globl  litmus_y
litmus_y:
        .dword  litmus_x
        .balign 64
