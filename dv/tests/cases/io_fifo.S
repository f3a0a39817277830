# I/O loads and stores: device registers, the FIFO register whose every read pops an entry, and
# cacheable traffic in between. FIFO values are checked by the harness and never used here

#define ROUNDS 48
#define IO_BASE 0x4000000000
#define IO_FIFO 0x4000000100

        .text
        .globl  main
main:
        li      a0, IO_BASE
        li      a1, IO_FIFO
        la      a3, buffer

        # registers of every size, written and read back
        li      t0, 0x0123456789abcdef
        sd      t0, 0(a0)
        sw      t0, 8(a0)
        sh      t0, 14(a0)
        sb      t0, 17(a0)
        ld      t1, 0(a0)
        lw      t1, 8(a0)
        lhu     t1, 14(a0)
        lb      t1, 17(a0)
        fence   iorw, iorw

        li      a2, ROUNDS
1:      ld      t2, 0(a1)
        ld      t6, 0(a3)
        sd      a2, 8(a3)
        lw      t3, 4(a1)
        sw      a2, 24(a0)
        lhu     t4, 2(a1)
        lb      t5, 7(a1)
        sd      a2, 32(a0)
        sb      a2, 41(a0)
        ld      t1, 32(a0)
        addi    a3, a3, 16
        addi    a2, a2, -1
        bnez    a2, 1b

        fence   o, i
        ld      t1, 24(a0)
        li      a0, 0
        ret

        .data
        .balign 64
buffer:
        .space  ROUNDS * 16 + 64

        .section .io, "aw", @nobits
        .space  4096
