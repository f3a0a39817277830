# 8-byte copy of 256 KiB into a second buffer, so every victim is dirty
#include "pattern.inc"

#define COPY_BYTES (256 * 1024)
#define COPY_DWORDS (COPY_BYTES / 8)

        .text
        .globl  main
main:
        # copy, four doublewords per iteration
        la      a0, source
        la      a1, dest
        li      a2, COPY_BYTES
        add     a2, a0, a2
1:      ld      t0, 0(a0)
        ld      t1, 8(a0)
        ld      t2, 16(a0)
        ld      t3, 24(a0)
        sd      t0, 0(a1)
        sd      t1, 8(a1)
        sd      t2, 16(a1)
        sd      t3, 24(a1)
        addi    a0, a0, 32
        addi    a1, a1, 32
        bltu    a0, a2, 1b

        # sum of the copy
        la      a1, dest
        li      a2, COPY_BYTES
        add     a2, a1, a2
        li      a3, 0
        li      a4, 0
2:      ld      t0, 0(a1)
        ld      t1, 8(a1)
        ld      t2, 16(a1)
        ld      t3, 24(a1)
        add     a3, a3, t0
        add     a4, a4, t1
        add     a3, a3, t2
        add     a4, a4, t3
        addi    a1, a1, 32
        bltu    a1, a2, 2b

        add     a3, a3, a4
        PATTERN_SUM a5, (COPY_DWORDS * (COPY_DWORDS - 1) / 2), COPY_DWORDS
        sub     a0, a3, a5
        snez    a0, a0
        ret

        .data
        .balign 64
source:
        PATTERN_DWORDS COPY_DWORDS

        .bss
        .balign 64
dest:
        .space  COPY_BYTES
