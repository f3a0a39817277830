# Four predicted loop-invariant loads on dirty lines that a miss stream keeps evicting from their
# cache sets

#include "evict.inc"

#define ROUNDS 600
#define LINE(k) ((k) * 0x100 + (k) * 8)

        .text
        .globl  main
main:
        la      a0, evict_p0
        li      a1, ROUNDS
        li      s0, 0
1:      ld      t0, LINE(0)(a0)
        ld      t1, LINE(1)(a0)
        ld      t2, LINE(2)(a0)
        ld      t3, LINE(3)(a0)
        add     s0, s0, t0
        add     s0, s0, t1
        add     s0, s0, t2
        add     s0, s0, t3

        # Dirty the line of this round's set, so that its eviction is a WriteBack and the L2 stops
        # snooping it
        andi    t4, a1, 3
        slli    t5, t4, 8
        add     t5, t5, a0
        sd      s0, 32(t5)

        # Four other lines of the same set, from one of two groups of four
        srli    t6, a1, 2
        andi    t6, t6, 1
        slli    t6, t6, 16
        add     t6, t6, t5
        EVICT_SET t6

        addi    a1, a1, -1
        bnez    a1, 1b

        li      a0, 0
        ret

        .data
        .balign 16384
        .globl  evict_p0, evict_p1, evict_p2, evict_p3
evict_p0:
        .dword  0x0123456789abcdef
        .space  LINE(1) - 8
evict_p1:
        .dword  0x1123456789abcdef
        .space  LINE(2) - LINE(1) - 8
evict_p2:
        .dword  0x2123456789abcdef
        .space  LINE(3) - LINE(2) - 8
evict_p3:
        .dword  0x3123456789abcdef
        .space  9 * WAY - LINE(3) - 8
