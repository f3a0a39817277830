# Six loads of one record in every iteration, each from its own PC

#define FIELDS 6
#define ROUNDS 4096

        .text
        .globl  main
main:
        # Fill the record
        la      a0, record
        li      t1, 0x9E3779B97F4A7C15
        mv      t2, t1
        li      t0, FIELDS
1:      sd      t2, 0(a0)
        add     t2, t2, t1
        addi    a0, a0, 8
        addi    t0, t0, -1
        bnez    t0, 1b

        la      a0, record
        li      a1, ROUNDS
        li      s0, 0

        # The loads are back to back, so their AT banks (PC[3:2]) rotate and
        # any two that commit together leave the update queue as a pair. With
        # six entries in turn and a pair leaving every cycle, each update finds
        # its entry in the last two slots of the write-through buffer, which the
        # pair in U1 pushes out in that cycle.
        .balign 16
2:      ld      t0, 0(a0)
        ld      t1, 8(a0)
        ld      t2, 16(a0)
        ld      t3, 24(a0)
        ld      t4, 32(a0)
        ld      t5, 40(a0)
        add     t0, t0, t1
        add     t2, t2, t3
        add     t4, t4, t5
        add     s0, s0, t0
        add     s0, s0, t2
        add     s0, s0, t4
        addi    a1, a1, -1
        bnez    a1, 2b

        # sum of k * step for k = 1..FIELDS, ROUNDS times
        li      t0, FIELDS * (FIELDS + 1) / 2 * ROUNDS
        li      t1, 0x9E3779B97F4A7C15
        mul     t0, t0, t1
        sub     a0, s0, t0
        snez    a0, a0
        ret

        .bss
        .balign 64
record: .space  FIELDS * 8
