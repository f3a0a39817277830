# Sixteen loads to every missing line, past the MSHR's merge limit

#define LINES 4096
#define STEP 0x9E3779B97F4A7C15

        .text
        .globl  main
main:
        # doubleword k holds (k + 1) * STEP
        la      a0, array
        li      t0, LINES * 8
        li      t1, STEP
        mv      t2, t1
1:      sd      t2, 0(a0)
        add     t2, t2, t1
        addi    a0, a0, 8
        addi    t0, t0, -1
        bnez    t0, 1b

        # every doubleword twice, in one burst per line
        la      a0, array
        li      t0, LINES
        li      s0, 0
2:      ld      a1, 0(a0)
        ld      a2, 8(a0)
        ld      a3, 16(a0)
        ld      a4, 24(a0)
        ld      a5, 32(a0)
        ld      a6, 40(a0)
        ld      a7, 48(a0)
        ld      t2, 56(a0)
        ld      t3, 0(a0)
        ld      t4, 8(a0)
        ld      t5, 16(a0)
        ld      t6, 24(a0)
        ld      s2, 32(a0)
        ld      s3, 40(a0)
        ld      s4, 48(a0)
        ld      s5, 56(a0)
        add     a1, a1, a2
        add     a3, a3, a4
        add     a5, a5, a6
        add     a7, a7, t2
        add     t3, t3, t4
        add     t5, t5, t6
        add     s2, s2, s3
        add     s4, s4, s5
        add     a1, a1, a3
        add     a5, a5, a7
        add     t3, t3, t5
        add     s2, s2, s4
        add     a1, a1, a5
        add     t3, t3, s2
        add     s0, s0, a1
        add     s0, s0, t3
        addi    a0, a0, 64
        addi    t0, t0, -1
        bnez    t0, 2b

        # twice the sum of (k + 1) * STEP over every doubleword
        li      t0, LINES * 8 * (LINES * 8 + 1)
        li      t1, STEP
        mul     t0, t0, t1
        sub     a0, s0, t0
        snez    a0, a0
        ret

        .bss
        .balign 64
array:  .space  LINES * 64
