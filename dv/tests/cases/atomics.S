# AMOs, LR/SC and fences on lines that plain loads also read

#define ADD_ROUNDS 512
#define SWAP_ROUNDS 256
#define LRSC_ROUNDS 512
#define ADD_STEP 3

# rd = the smaller (larger) of a and b under the given comparison, using t5 and t6
.macro SELECT_MIN rd, a, b, compare
        \compare t5, \b, \a
        neg     t5, t5
        xor     t6, \a, \b
        and     t6, t6, t5
        xor     \rd, \a, t6
.endm

.macro SELECT_MAX rd, a, b, compare
        \compare t5, \a, \b
        neg     t5, t5
        xor     t6, \a, \b
        and     t6, t6, t5
        xor     \rd, \a, t6
.endm

        .text
        .globl  main
main:
        # amoadd.d, with a plain load of the counter ahead of each AMO
        la      a0, counter
        li      a1, ADD_ROUNDS
        li      a2, ADD_STEP
1:      ld      t1, 0(a0)
        amoadd.d t2, a2, (a0)
        bne     t1, t2, fail
        addi    a1, a1, -1
        bnez    a1, 1b
        ld      t1, 0(a0)
        li      t2, ADD_ROUNDS * ADD_STEP
        bne     t1, t2, fail

        # amoswap.w with each ordering, old value sign-extended
        la      a0, swap_word
        li      a1, SWAP_ROUNDS
        li      a3, 0x8badf00d
        li      t1, 0
2:      amoswap.w t2, a3, (a0)
        bne     t1, t2, fail
        sext.w  t1, a3
        addi    a3, a3, 0x123
        amoswap.w.aq t2, a3, (a0)
        bne     t1, t2, fail
        sext.w  t1, a3
        addi    a3, a3, 0x123
        amoswap.w.rl t2, a3, (a0)
        bne     t1, t2, fail
        sext.w  t1, a3
        addi    a3, a3, 0x123
        amoswap.w.aqrl t2, a3, (a0)
        bne     t1, t2, fail
        sext.w  t1, a3
        lw      t3, 0(a0)
        bne     t1, t3, fail
        addi    a3, a3, 0x123
        addi    a1, a1, -1
        bnez    a1, 2b

        # lr.d/sc.d increment, then a plain load of the result
        la      a0, lrsc_counter
        li      a1, LRSC_ROUNDS
3:      lr.d    t1, (a0)
        addi    t1, t1, 1
        sc.d    t2, t1, (a0)
        bnez    t2, 3b
        ld      t3, 0(a0)
        bne     t1, t3, fail
        addi    a1, a1, -1
        bnez    a1, 3b
        li      t2, LRSC_ROUNDS
        bne     t3, t2, fail

        # SC without a reservation fails and leaves memory alone
        li      t1, -1
        sc.d    t2, t1, (a0)
        beqz    t2, fail
        ld      t3, 0(a0)
        li      t2, LRSC_ROUNDS
        bne     t3, t2, fail

        # lr.w/sc.w with acquire and release
        la      a0, lrsc_word
        li      a1, 64
4:      lr.w.aq t1, (a0)
        addi    t1, t1, -7
        sc.w.rl t2, t1, (a0)
        bnez    t2, 4b
        addi    a1, a1, -1
        bnez    a1, 4b
        lw      t3, 0(a0)
        li      t2, -64 * 7
        bne     t3, t2, fail

        # every other AMO, old values and results against a register model
        # (a6 models the doubleword, a7 the sign-extended word)
        la      a0, operands
        la      a5, scratch
        li      a1, 16
5:      ld      t0, 0(a0)
        ld      t1, 8(a0)
        sext.w  a2, t0
        sext.w  a3, t1
        sd      t0, 0(a5)
        mv      a6, t0
        amoand.d t2, t1, (a5)
        bne     t2, a6, fail
        and     a6, a6, t1
        amoor.d t2, t0, (a5)
        bne     t2, a6, fail
        or      a6, a6, t0
        amoxor.d t2, t1, (a5)
        bne     t2, a6, fail
        xor     a6, a6, t1
        amomin.d t2, t1, (a5)
        bne     t2, a6, fail
        SELECT_MIN a6, a6, t1, slt
        amomax.d t2, t0, (a5)
        bne     t2, a6, fail
        SELECT_MAX a6, a6, t0, slt
        amominu.d t2, t1, (a5)
        bne     t2, a6, fail
        SELECT_MIN a6, a6, t1, sltu
        amomaxu.d t2, t0, (a5)
        bne     t2, a6, fail
        SELECT_MAX a6, a6, t0, sltu
        ld      t3, 0(a5)
        bne     t3, a6, fail

        # unsigned order of sign-extended words matches that of the words
        sw      t0, 8(a5)
        mv      a7, a2
        addi    a4, a5, 8
        amoadd.w t2, t1, (a4)
        bne     t2, a7, fail
        addw    a7, a7, a3
        amoor.w t2, t1, (a4)
        bne     t2, a7, fail
        or      a7, a7, a3
        amoxor.w t2, t0, (a4)
        bne     t2, a7, fail
        xor     a7, a7, a2
        amomin.w.aq t2, t1, (a4)
        bne     t2, a7, fail
        SELECT_MIN a7, a7, a3, slt
        amomax.w.rl t2, t0, (a4)
        bne     t2, a7, fail
        SELECT_MAX a7, a7, a2, slt
        amominu.w t2, t1, (a4)
        bne     t2, a7, fail
        SELECT_MIN a7, a7, a3, sltu
        amomaxu.w.aqrl t2, t0, (a4)
        bne     t2, a7, fail
        SELECT_MAX a7, a7, a2, sltu
        lw      t3, 0(a4)
        bne     t3, a7, fail
        addi    a0, a0, 16
        addi    a1, a1, -1
        bnez    a1, 5b

        # fences
        fence   rw, rw
        fence   r, r
        fence   w, w
        .insn   i 0x0f, 1, x0, x0, 0
        fence   iorw, iorw

        li      a0, 0
        ret
fail:
        li      a0, 1
        ret

        .data
        .balign 64
counter:
        .dword  0
        .balign 64
swap_word:
        .word   0
        .balign 64
lrsc_counter:
        .dword  0
        .balign 64
lrsc_word:
        .word   0
        .balign 64
scratch:
        .dword  0, 0
        .balign 64
operands:
        .set    k, 0
        .rept   16
        .dword  (k + 1) * 0x9E3779B97F4A7C15, (k + 3) * 0xC2B2AE3D27D4EB4F
        .set    k, k + 1
        .endr
