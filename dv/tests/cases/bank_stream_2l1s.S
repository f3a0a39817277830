# Two loads and one store per cycle on distinct banks: loads read doublewords
# 0 to 3 of each source line, stores write doublewords 4 and 5 of a second array
#include "pattern.inc"

#define ARRAY_BYTES (16 * 1024)
#define ARRAY_LINES (ARRAY_BYTES / 64)
#define PASSES 24

        .text
        .globl  main
main:
        # Each fourth dispatch slot next to two loads and a store carries the loop overhead, so the
        # core's in-order dispatch of two loads and one store per cycle is never the limit
        addi    sp, sp, -64
        sd      s0, 0(sp)
        sd      s1, 8(sp)
        sd      s2, 16(sp)
        sd      s3, 24(sp)
        sd      s4, 32(sp)
        sd      s5, 40(sp)
        sd      s6, 48(sp)
        sd      s7, 56(sp)
        addi    sp, sp, -32
        sd      s8, 0(sp)
        sd      s9, 8(sp)
        sd      s10, 16(sp)
        li      s0, (PASSES * ARRAY_LINES / 8)
        li      s1, 0
        la      s2, source
        la      s3, dest
        li      s4, (ARRAY_BYTES - 1)
        mv      a0, s2
        mv      a1, s3
1:
        ld      t0, 0(a0)
        ld      t1, 8(a0)
        sd      t0, 32(a1)
        addi    s1, s1, 256
        ld      t2, 16(a0)
        ld      t3, 24(a0)
        sd      t2, 40(a1)
        and     s1, s1, s4
        ld      t4, 64(a0)
        ld      t5, 72(a0)
        sd      t4, 96(a1)
        add     a3, s2, s1
        ld      t6, 80(a0)
        ld      a5, 88(a0)
        sd      t6, 104(a1)
        add     a4, s3, s1
        ld      a6, 128(a0)
        ld      a7, 136(a0)
        sd      a6, 160(a1)
        ld      s5, 144(a0)
        ld      s6, 152(a0)
        sd      s5, 168(a1)
        ld      s7, 192(a0)
        ld      s8, 200(a0)
        sd      s7, 224(a1)
        ld      s9, 208(a0)
        ld      s10, 216(a0)
        sd      s9, 232(a1)
        ld      t0, 0(a3)
        ld      t1, 8(a3)
        sd      t0, 32(a4)
        addi    s1, s1, 256
        ld      t2, 16(a3)
        ld      t3, 24(a3)
        sd      t2, 40(a4)
        and     s1, s1, s4
        ld      t4, 64(a3)
        ld      t5, 72(a3)
        sd      t4, 96(a4)
        add     a0, s2, s1
        ld      t6, 80(a3)
        ld      a5, 88(a3)
        sd      t6, 104(a4)
        add     a1, s3, s1
        ld      a6, 128(a3)
        ld      a7, 136(a3)
        sd      a6, 160(a4)
        addi    s0, s0, -1
        ld      s5, 144(a3)
        ld      s6, 152(a3)
        sd      s5, 168(a4)
        ld      s7, 192(a3)
        ld      s8, 200(a3)
        sd      s7, 224(a4)
        ld      s9, 208(a3)
        ld      s10, 216(a3)
        sd      s9, 232(a4)
        bnez    s0, 1b
        ld      s8, 0(sp)
        ld      s9, 8(sp)
        ld      s10, 16(sp)
        addi    sp, sp, 32
        ld      s0, 0(sp)
        ld      s1, 8(sp)
        ld      s2, 16(sp)
        ld      s3, 24(sp)
        ld      s4, 32(sp)
        ld      s5, 40(sp)
        ld      s6, 48(sp)
        ld      s7, 56(sp)
        addi    sp, sp, 64

        # dest line k holds source doublewords 8k and 8k + 2 at 4 and 5
        la      a1, dest
        li      a2, ARRAY_BYTES
        add     a2, a1, a2
        li      a3, 0
        li      a4, 0
2:      ld      t0, 32(a1)
        ld      t1, 40(a1)
        add     a3, a3, t0
        add     a4, a4, t1
        addi    a1, a1, 64
        bltu    a1, a2, 2b

        # expect sum over k of (8k) and of (8k + 2)
        PATTERN_SUM a5, (4 * ARRAY_LINES * (ARRAY_LINES - 1)), ARRAY_LINES
        PATTERN_SUM a6, (4 * ARRAY_LINES * (ARRAY_LINES - 1) + 2 * ARRAY_LINES), ARRAY_LINES
        sub     a0, a3, a5
        sub     a1, a4, a6
        or      a0, a0, a1
        snez    a0, a0
        ret

        .data
        .balign 64
source:
        PATTERN_DWORDS (ARRAY_BYTES / 8)

        .bss
        .balign 64
dest:
        .space  ARRAY_BYTES
