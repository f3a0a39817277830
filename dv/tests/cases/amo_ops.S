# Every AMO operation at both widths and with each ordering, on one line

#define ROUNDS 16

# All nine operations on one doubleword and on both words of the next
.macro AMO_ALL suffix, a, b
        amoswap.d\suffix  t2, \a, (a0)
        amoadd.d\suffix   t2, \b, (a0)
        amoxor.d\suffix   t2, \a, (a0)
        amoand.d\suffix   t2, \b, (a0)
        amoor.d\suffix    t2, \a, (a0)
        amomin.d\suffix   t2, \b, (a0)
        amomax.d\suffix   t2, \a, (a0)
        amominu.d\suffix  t2, \b, (a0)
        amomaxu.d\suffix  t2, \a, (a0)
        ld      t3, 0(a0)
        amoswap.w\suffix  t2, \a, (a3)
        amoadd.w\suffix   t2, \b, (a4)
        amoxor.w\suffix   t2, \a, (a3)
        amoand.w\suffix   t2, \b, (a4)
        amoor.w\suffix    t2, \a, (a3)
        amomin.w\suffix   t2, \b, (a4)
        amomax.w\suffix   t2, \a, (a3)
        amominu.w\suffix  t2, \b, (a4)
        amomaxu.w\suffix  t2, \a, (a3)
        ld      t3, 8(a0)
.endm

        .text
        .globl  main
main:
        la      a0, amo_target
        addi    a3, a0, 8
        addi    a4, a0, 12
        la      a1, operands
        li      a2, ROUNDS
1:      ld      t0, 0(a1)
        ld      t1, 8(a1)
        sd      t1, 0(a0)
        sd      t0, 8(a0)
        AMO_ALL , t0, t1
        AMO_ALL .aq, t1, t0
        AMO_ALL .rl, t0, t1
        AMO_ALL .aqrl, t1, t0
        addi    a1, a1, 16
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

        .data
        .balign 64
amo_target:
        .dword  0, 0
        .balign 64
operands:
        .set    k, 0
        .rept   ROUNDS
        .dword  (k + 1) * 0x9E3779B97F4A7C15, (k + 5) * 0xC2B2AE3D27D4EB4F ^ (k << 31)
        .set    k, k + 1
        .endr
