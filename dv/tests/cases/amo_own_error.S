# Atomics on lines the cache has never held, so that each sends one ownership request of its own.
# Nothing reads those lines before the fence, because a load that brought a line in first would
# leave its atomic nothing to ask for

#define GROUPS 2
#define GROUP_BYTES 256

        .text
        .globl  main
main:
        la      a0, targets
        li      a1, GROUPS
        li      t0, 0x0123456789abcdef

1:      addi    a2, a0, 8
        amoadd.d t1, t0, (a2)

        addi    a2, a0, 64 + 20
        amoswap.w.aq t1, t0, (a2)

        addi    a2, a0, 128 + 48
        lr.d    t1, (a2)
        addi    t2, t1, 1
        sc.d    t3, t2, (a2)
        bnez    t3, fail

        addi    a2, a0, 192 + 4
        amoor.w.aqrl t1, t0, (a2)

        addi    a0, a0, GROUP_BYTES
        addi    a1, a1, -1
        bnez    a1, 1b

        # read back what the atomics left
        fence   rw, rw
        la      a0, targets
        li      a1, GROUPS
        li      s0, 0
2:      ld      t1, 8(a0)
        add     s0, s0, t1
        lw      t1, 64 + 20(a0)
        add     s0, s0, t1
        ld      t1, 128 + 48(a0)
        add     s0, s0, t1
        lw      t1, 192 + 4(a0)
        add     s0, s0, t1
        addi    a0, a0, GROUP_BYTES
        addi    a1, a1, -1
        bnez    a1, 2b

        li      a0, 0
        ret
fail:   li      a0, 1
        ret

        .data
        .balign 4096
targets:
        .set    k, 0
        .rept   GROUPS * GROUP_BYTES / 8
        .dword  (k + 1) * 0x9E3779B97F4A7C15
        .set    k, k + 1
        .endr
