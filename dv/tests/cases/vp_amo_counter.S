# A counter read by a confident zero-stride load and updated by AMOADD, then by LR/SC

#define ROUNDS 400
#define STEP 5

        .text
        .globl  main
main:
        la      a0, counter
        li      a1, ROUNDS
        li      a2, STEP
        li      s0, 0
1:      ld      t1, 0(a0)
        add     s0, s0, t1
        ld      t1, 0(a0)
        add     s0, s0, t1
        andi    t3, a1, 7
        bnez    t3, 2f
        amoadd.d t2, a2, (a0)
2:      addi    a1, a1, -1
        bnez    a1, 1b

        li      a1, ROUNDS
3:      ld      t1, 0(a0)
        add     s0, s0, t1
        ld      t1, 0(a0)
        add     s0, s0, t1
        andi    t3, a1, 7
        bnez    t3, 5f
4:      lr.d    t2, (a0)
        add     t2, t2, a2
        sc.d    t4, t2, (a0)
        bnez    t4, 4b
5:      addi    a1, a1, -1
        bnez    a1, 3b

        # ROUNDS / 8 updates of STEP in each phase
        ld      t1, 0(a0)
        li      t2, ROUNDS / 8 * STEP * 2
        sub     a0, t1, t2
        snez    a0, a0
        ret

        .data
        .balign 64
counter: .dword 0
         .space 56
