# Four loop-invariant loads that share one value-table set, a fifth that evicts one of them now
# and then, and stores and AMOs to their doublewords

#define ROUNDS 3000
#define SET 128

        .text
        .globl  main
main:
        la      a0, churn
        li      a1, ROUNDS
        li      s0, 0
1:      ld      t0, 0(a0)
        ld      t1, SET(a0)
        ld      t2, 2 * SET(a0)
        ld      t3, 3 * SET(a0)
        add     s0, s0, t0
        add     s0, s0, t1
        add     s0, s0, t2
        add     s0, s0, t3

        # A fifth doubleword of the set every eighth round
        andi    t4, a1, 7
        bnez    t4, 2f
        ld      t5, 4 * SET(a0)
        add     s0, s0, t5

        # A store to one of the four every eighth round, in turn
2:      andi    t4, a1, 7
        bnez    t4, 3f
        srli    t4, a1, 3
        andi    t4, t4, 3
        slli    t4, t4, 7
        add     t4, t4, a0
        sd      a1, 0(t4)

        # A store to the set that no load reads, and an AMO to one of the four with a store behind it
3:      andi    t4, a1, 1
        bnez    t4, 4f
        sd      s0, 5 * SET(a0)
4:      andi    t4, a1, 31
        bnez    t4, 5f
        srli    t4, a1, 5
        andi    t4, t4, 3
        slli    t4, t4, 7
        add     t4, t4, a0
        amoadd.d t5, a1, (t4)
        sd      t5, 5 * SET + 8(a0)
5:      addi    a1, a1, -1
        bnez    a1, 1b

        li      a0, 0
        ret

        .data
        .balign 4096
churn:
        .set    k, 0
        .rept   6 * SET / 8
        .dword  (k + 3) * 0x9E3779B97F4A7C15
        .set    k, k + 1
        .endr
