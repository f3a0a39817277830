# A store whose address comes from a load and a short chain, and a load of the same doubleword
# right behind it, among loads of other lines

#define ITERATIONS 300

        .text
        .globl  main
main:
        la      s0, ss_data
        la      s1, ss_pointer
        la      s2, ss_other
        li      a1, 1
        li      a2, ITERATIONS
1:      ld      t0, 0(s1)
        addi    t0, t0, 0
        addi    t0, t0, 0
        addi    t0, t0, 0
        sd      a1, 0(t0)
        ld      t2, 0(s2)
        ld      t1, 0(s0)
        ld      t3, 64(s2)
        add     a1, a1, t1
        add     a1, a1, t2
        add     a1, a1, t3
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

        .data
        .balign 64
ss_data:
        .dword  0
        .balign 64
ss_pointer:
        .dword  ss_data
        .balign 64
ss_other:
        .dword  3
        .balign 64
        .dword  5
