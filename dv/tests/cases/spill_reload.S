# Loop that spills its state to the stack and reloads it a few instructions
# later, as compiled code does under register pressure; the same recurrence
# is then run in registers and the results compared

#define ITERATIONS 2000

        .text
        .globl  main
main:
        addi    sp, sp, -64
        li      a3, 0x9E3779B97F4A7C15

        # spilled version
        li      t0, 1
        li      t1, 3
        li      a2, ITERATIONS
1:      sd      t0, 0(sp)
        sd      t1, 8(sp)
        sd      a2, 16(sp)
        mul     t0, t0, a3
        add     t1, t1, t0
        mv      a2, t1
        ld      t2, 0(sp)
        ld      t3, 8(sp)
        add     t2, t2, t1
        xor     t3, t3, t0
        sd      t2, 24(sp)
        ld      a2, 16(sp)
        ld      t0, 24(sp)
        mv      t1, t3
        addi    a2, a2, -1
        bnez    a2, 1b
        mv      a4, t0
        mv      a5, t1

        # same recurrence in registers
        li      t0, 1
        li      t1, 3
        li      a2, ITERATIONS
2:      mul     t4, t0, a3
        add     t5, t1, t4
        add     t0, t0, t5
        xor     t1, t1, t4
        addi    a2, a2, -1
        bnez    a2, 2b

        sub     a0, a4, t0
        sub     a1, a5, t1
        or      a0, a0, a1
        snez    a0, a0
        addi    sp, sp, 64
        ret
