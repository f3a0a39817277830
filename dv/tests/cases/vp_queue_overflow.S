# Two loads of one AT bank and two rows, a taken branch between them, and a
# cache miss every INNER iterations. While the miss holds the ROB head the LDQ
# fills with completed instances, which then commit four instructions a cycle.

#define OUTER 512
#define INNER 8

        .text
        .globl  main
main:
        la      s0, pair
        li      t1, 0x9E3779B97F4A7C15
        slli    t2, t1, 1
        sd      t1, 0(s0)
        sd      t2, 8(s0)
        la      s1, lines
        li      s3, OUTER
        li      s4, 0
        j       outer

        # The miss load sits at offset 4, in bank 1
        .balign 64
outer:  addi    s1, s1, 64
        ld      t0, -64(s1)
        add     s4, s4, t0
        li      s2, INNER
        j       first

        # Both loads at offset 0 of a 64-byte block, so both are in bank 0
        .balign 64
first:  ld      a0, 0(s0)
        j       second

        .balign 64
second: ld      a1, 8(s0)
        addi    s2, s2, -1
        bnez    s2, first
        addi    s3, s3, -1
        bnez    s3, outer

        # The lines are never written, so the miss loads sum to 0
        sub     a0, a0, t1
        sub     a1, a1, t2
        or      a0, a0, a1
        or      a0, a0, s4
        snez    a0, a0
        ret

        .data
        .balign 64
pair:   .dword  0, 0

        .bss
        .balign 64
lines:  .space  OUTER * 64
