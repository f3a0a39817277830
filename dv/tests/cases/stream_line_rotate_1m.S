# One load per 64-byte line over 1 MiB, the doubleword rotating through the line
#include "pattern.inc"

#define STREAM_BYTES (1024 * 1024)
#define STREAM_LINES (STREAM_BYTES / 64)

# Line k reads doubleword 8k + (k mod 8)
#define INDEX_SUM (4 * STREAM_LINES * (STREAM_LINES - 1) + 28 * (STREAM_LINES / 8))

        .text
        .globl  main
main:
        la      a0, stream
        li      a2, STREAM_BYTES
        add     a2, a0, a2
        li      a3, 0
        li      a4, 0
1:      ld      t0, 0(a0)
        ld      t1, 72(a0)
        ld      t2, 144(a0)
        ld      t3, 216(a0)
        ld      t4, 288(a0)
        ld      a5, 360(a0)
        ld      a6, 432(a0)
        ld      a7, 504(a0)
        add     a3, a3, t0
        add     a4, a4, t1
        add     a3, a3, t2
        add     a4, a4, t3
        add     a3, a3, t4
        add     a4, a4, a5
        add     a3, a3, a6
        add     a4, a4, a7
        addi    a0, a0, 512
        bltu    a0, a2, 1b

        add     a3, a3, a4
        PATTERN_SUM a5, INDEX_SUM, STREAM_LINES
        sub     a0, a3, a5
        snez    a0, a0
        ret

        .data
        .balign 64
stream:
        PATTERN_DWORDS (STREAM_BYTES / 8)
