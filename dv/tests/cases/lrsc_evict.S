# LR/SC increments with loads of four other lines of the same set right behind them. The loads miss
# while the LR's hold-off runs and must leave the reserved way alone

#include "evict.inc"

#define ROUNDS 300

        .text
        .globl  main
main:
        la      a0, lrsc_evict_line
        li      a1, ROUNDS
        li      s0, 0
1:      lr.d    t0, (a0)
        addi    t0, t0, 1
        sc.d    t1, t0, (a0)
        bnez    t1, 1b
        add     s0, s0, t0

        # Four lines of its set, from one of two groups
        andi    t6, a1, 1
        slli    t6, t6, 16
        add     t6, t6, a0
        EVICT_SET t6

        addi    a1, a1, -1
        bnez    a1, 1b

        ld      t0, (a0)
        li      t1, ROUNDS
        sub     a0, t0, t1
        snez    a0, a0
        ret

        .data
        .balign 16384
        .globl  lrsc_evict_line
lrsc_evict_line:
        .dword  0
        .space  9 * WAY - 8
