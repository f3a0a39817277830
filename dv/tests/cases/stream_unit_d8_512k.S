# Unit-stride stream of 8-byte loads over 512 KiB
#include "pattern.inc"

#define STREAM_BYTES (512 * 1024)
#define STREAM_DWORDS (STREAM_BYTES / 8)

        .text
        .globl  main
main:
        la      a0, stream
        li      a2, STREAM_BYTES
        add     a2, a0, a2
        li      a3, 0
        li      a4, 0
1:      ld      t0, 0(a0)
        ld      t1, 8(a0)
        ld      t2, 16(a0)
        ld      t3, 24(a0)
        ld      t4, 32(a0)
        ld      a5, 40(a0)
        ld      a6, 48(a0)
        ld      a7, 56(a0)
        add     a3, a3, t0
        add     a4, a4, t1
        add     a3, a3, t2
        add     a4, a4, t3
        add     a3, a3, t4
        add     a4, a4, a5
        add     a3, a3, a6
        add     a4, a4, a7
        addi    a0, a0, 64
        bltu    a0, a2, 1b

        add     a3, a3, a4
        PATTERN_SUM a5, (STREAM_DWORDS * (STREAM_DWORDS - 1) / 2), STREAM_DWORDS
        sub     a0, a3, a5
        snez    a0, a0
        ret

        .data
        .balign 64
stream:
        PATTERN_DWORDS STREAM_DWORDS
