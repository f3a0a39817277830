# Two strided loads that share an address-table index but not the in-flight key

#define ROWS 32
#define ROW_LEN 128
#define PASSES 2

        .text
        .globl  main
main:
        la      a2, table_b
        li      s0, 0
        li      s2, PASSES
        li      t3, ROW_LEN * 8
pass:   la      a0, table_a
        li      s1, ROWS
        add     a1, a0, t3
        j       load_a

        # Load a starts a 4 KiB block and load b lies 0x410 bytes after it. The two PCs then
        # differ in bits 4 and 10, which cancel in the index and leave the tags one apart.
        .balign 4096
load_a: ld      t0, 0(a0)
        addi    a0, a0, 8
        add     s0, s0, t0
        bne     a0, a1, load_a
        j       load_b

        # b reads a new line once a row, so it is still in flight when the next row's first
        # lookups of a are made
        .balign 1024
        .skip   16
load_b: ld      t1, 0(a2)
        addi    a2, a2, 64
        add     s0, s0, t1
        add     a1, a0, t3
        addi    s1, s1, -1
        bnez    s1, load_a
        addi    s2, s2, -1
        bnez    s2, pass

        # table_b reads as zero
        li      t0, PASSES * (ROWS * ROW_LEN * (ROWS * ROW_LEN - 1) / 2 * 0x100000001 + ROWS * ROW_LEN * 0x55)
        sub     a0, s0, t0
        snez    a0, a0
        ret

        .data
        .balign 64
table_a:
        .set    k, 0
        .rept   ROWS * ROW_LEN
        .quad   k * 0x100000001 + 0x55
        .set    k, k + 1
        .endr

        .bss
        .balign 64
table_b:
        .space  PASSES * ROWS * 64
