# Two loads and one store per cycle on distinct banks: loads read doublewords
# 0 to 3 of each source line, stores write doublewords 4 and 5 of a second array
#include "pattern.inc"

#define ARRAY_BYTES (16 * 1024)
#define ARRAY_LINES (ARRAY_BYTES / 64)
#define PASSES 24

        .text
        .globl  main
main:
        li      s0, PASSES
pass:
        la      a0, source
        la      a1, dest
        li      a2, ARRAY_BYTES
        add     a2, a0, a2
1:      ld      t0, 0(a0)
        ld      t1, 8(a0)
        sd      t0, 32(a1)
        ld      t2, 16(a0)
        ld      t3, 24(a0)
        sd      t2, 40(a1)
        ld      t4, 64(a0)
        ld      t5, 72(a0)
        sd      t4, 96(a1)
        ld      t6, 80(a0)
        ld      a3, 88(a0)
        sd      t6, 104(a1)
        ld      a4, 128(a0)
        ld      a5, 136(a0)
        sd      a4, 160(a1)
        ld      a6, 144(a0)
        ld      a7, 152(a0)
        sd      a6, 168(a1)
        ld      t0, 192(a0)
        ld      t1, 200(a0)
        sd      t0, 224(a1)
        ld      t2, 208(a0)
        ld      t3, 216(a0)
        sd      t2, 232(a1)
        addi    a0, a0, 256
        addi    a1, a1, 256
        bltu    a0, a2, 1b
        addi    s0, s0, -1
        bnez    s0, pass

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
