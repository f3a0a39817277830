# Atomics to the I/O region take access faults; the handler skips them. Operands leave the registers
# unchanged, so the trace and the skipped instructions agree on memory

#define IO_BASE 0x4000000000

        .text
        .globl  main
main:
        li      a0, IO_BASE
        addi    a1, a0, 8
        la      a2, counter
        li      t1, 5

        amoadd.d zero, zero, (a0)
        amoswap.w t0, zero, (a1)
        amoor.d.aq t0, zero, (a0)
        amomaxu.w.rl zero, zero, (a1)
        lr.d    t0, (a0)
        sc.d    t3, t0, (a0)
        lr.w.aq t0, (a1)

        # cacheable atomics and I/O accesses still work afterwards
        amoadd.d t0, t1, (a2)
        sd      t1, 16(a0)
        ld      t2, 16(a0)
        amoxor.w t0, t1, (a2)
        lr.d    t0, (a2)
        sc.d    t3, t1, (a2)
        li      a0, 0
        ret

        .data
        .balign 64
counter:
        .dword  0x100

        .section .io, "aw", @nobits
        .space  4096
