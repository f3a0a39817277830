# A loop load whose lookups run into the address table's sweep after a reset

#define COUNT 4096
#define PASSES 3

        .text
        .globl  main
        # The loop starts at main and reads data the image already holds, because a mid-run reset
        # starts the program over and the sweep lasts only 128 cycles
main:
        li      s1, PASSES
        li      s0, 0
        li      t3, COUNT * 8
1:      la      a0, table
        add     a1, a0, t3
2:      ld      t0, 0(a0)
        addi    a0, a0, 8
        add     s0, s0, t0
        bne     a0, a1, 2b
        addi    s1, s1, -1
        bnez    s1, 1b

        li      t0, PASSES * (COUNT * (COUNT - 1) / 2 * 0x100000001 + COUNT * 0x2b)
        sub     a0, s0, t0
        snez    a0, a0
        ret

        .data
        .balign 64
table:
        .set    k, 0
        .rept   COUNT
        .quad   k * 0x100000001 + 0x2b
        .set    k, k + 1
        .endr
