# A store whose address comes late, then a load of the same doubleword. The load runs ahead and
# violates once; once the store-set predictor has paired them, later instances wait

#ifndef ITERATIONS
#define ITERATIONS 200
#endif

        .text
        .globl  main
main:
        la      s0, ss_data
        ld      t1, 0(s0)
        fence   rw, rw
        li      a1, 1
        li      a2, ITERATIONS
1:      mv      t0, s0
        .rept   12
        addi    t0, t0, 0
        .endr
        sd      a1, 0(t0)
        ld      t1, 0(s0)
        add     a1, a1, t1
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

        .data
        .balign 64
ss_data:
        .dword  0
