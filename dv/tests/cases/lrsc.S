# LR/SC loops, and SCs that must fail for want of a reservation

#define ROUNDS 128

        .text
        .globl  main
main:
        # lr.d/sc.d increment
        la      a0, lrsc_counter
        li      a1, ROUNDS
1:      lr.d    t1, (a0)
        addi    t1, t1, 1
        sc.d    t2, t1, (a0)
        bnez    t2, 1b
        addi    a1, a1, -1
        bnez    a1, 1b

        # lr.w.aq/sc.w.rl on the upper word of a doubleword
        la      a0, lrsc_word
        addi    a0, a0, 4
        li      a1, ROUNDS
2:      lr.w.aq t1, (a0)
        addi    t1, t1, -3
        sc.w.rl t2, t1, (a0)
        bnez    t2, 2b
        addi    a1, a1, -1
        bnez    a1, 2b

        # lr.d.aqrl/sc.d.aqrl
        la      a0, lrsc_counter
        li      a1, ROUNDS / 2
3:      lr.d.aqrl t1, (a0)
        xori    t1, t1, 0x5a
        sc.d.aqrl t2, t1, (a0)
        bnez    t2, 3b
        addi    a1, a1, -1
        bnez    a1, 3b

        # SC right after a successful SC has no reservation
        la      a0, lrsc_counter
        la      a4, lrsc_other
        li      t1, -1
        sc.d    t2, t1, (a0)
        beqz    t2, fail

        # SC to another line than the LR's fails, and clears the reservation
        lr.d    t1, (a0)
        sc.d    t2, t1, (a4)
        beqz    t2, fail
        sc.d    t2, t1, (a0)
        beqz    t2, fail

        # A second LR moves the reservation to its own line
        lr.d    t1, (a0)
        lr.d    t3, (a4)
        sc.d    t2, t1, (a0)
        beqz    t2, fail

        # and a reservation still works after all that
4:      lr.w    t1, (a4)
        addi    t1, t1, 9
        sc.w    t2, t1, (a4)
        bnez    t2, 4b
        lw      t3, 0(a4)
        bne     t1, t3, fail

        li      a0, 0
        ret
fail:
        li      a0, 1
        ret

        .data
        .balign 64
lrsc_counter:
        .dword  0x1000
        .balign 64
lrsc_word:
        .dword  0x7777777700000000
        .balign 64
lrsc_other:
        .dword  0x40
