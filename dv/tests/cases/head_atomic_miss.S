# AMOs on lines that a miss stream evicts and that plain stores keep in the store buffer, so that
# most AMOs at the ROB head wait for a drain and then ask for ownership, and LR/SC loops

#include "evict.inc"

#define ROUNDS 400
#define LINE(k) ((k) * 0x100)

        .text
        .globl  main
main:
        la      a0, head_a0
        la      a2, head_lr
        li      a1, ROUNDS
        li      s0, 0
1:      andi    t4, a1, 3
        slli    t5, t4, 8
        add     t5, t5, a0

        # A plain store to the next line, then an AMO to this round's line
        xori    t6, t4, 1
        slli    t6, t6, 8
        add     t6, t6, a0
        sd      a1, 8(t6)
        andi    t4, a1, 4
        bnez    t4, 2f
        amoadd.d t0, a1, (t5)
        j       3f
2:      addi    t4, t5, 4
        amoxor.w t0, a1, (t4)
3:      add     s0, s0, t0

        # An LR/SC increment every fourth round, on a line in a set of its own, so that only the
        # agent takes it away (lrsc_evict has the evictions)
        andi    t4, a1, 3
        bnez    t4, 5f
        srli    t6, a1, 2
        andi    t6, t6, 3
        slli    t6, t6, 3
        add     t6, t6, a2
4:      lr.d    t0, (t6)
        addi    t0, t0, 3
        sc.d    t1, t0, (t6)
        bnez    t1, 4b
        add     s0, s0, t0

        # Evict the line of the next round's atomic with four other lines of its set
5:      addi    t4, a1, -1
        andi    t4, t4, 3
        slli    t6, t4, 8
        add     t6, t6, a0
        srli    t4, a1, 2
        andi    t4, t4, 1
        slli    t4, t4, 16
        add     t6, t6, t4
        EVICT_SET t6
        ld      t0, 24(t5)
        add     s0, s0, t0

        addi    a1, a1, -1
        bnez    a1, 1b

        li      a0, 0
        ret

        .data
        .balign 16384
        .globl  head_a0, head_a1, head_a2, head_a3
head_a0:
        .dword  1, 2, 3, 4
        .space  LINE(1) - 32
head_a1:
        .dword  5, 6, 7, 8
        .space  LINE(2) - LINE(1) - 32
head_a2:
        .dword  9, 10, 11, 12
        .space  LINE(3) - LINE(2) - 32
head_a3:
        .dword  13, 14, 15, 16
        .space  0x800 - LINE(3) - 32
        .globl  head_lr
head_lr:
        .dword  17, 18, 19, 20
        .space  9 * WAY - 0x800 - 32
