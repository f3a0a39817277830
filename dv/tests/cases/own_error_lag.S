# Each round dirties the four ways of one cache set, then runs an AMO on a fifth line of that set, so
# the AMO's ownership request evicts a dirty line and its WriteBack is in flight beside it

#define ROUNDS 32
#define WAY_STRIDE 16384

        .text
        .globl  main
main:
        la      a0, lag_atomics
        li      a1, ROUNDS
        li      a3, WAY_STRIDE
        li      t0, 0x0123456789abcdef

1:      add     a2, a0, a3
        sd      t0, 0(a2)
        add     a2, a2, a3
        sd      t0, 8(a2)
        add     a2, a2, a3
        sd      t0, 16(a2)
        add     a2, a2, a3
        sd      t0, 24(a2)
        fence   rw, rw

        amoadd.d t1, t0, (a0)
        fence   rw, rw

        addi    t0, t0, 0x111
        addi    a0, a0, 64
        addi    a1, a1, -1
        bnez    a1, 1b

        # read back what the atomics left
        la      a0, lag_atomics
        li      a1, ROUNDS
        li      s0, 0
2:      ld      t1, 0(a0)
        add     s0, s0, t1
        addi    a0, a0, 64
        addi    a1, a1, -1
        bnez    a1, 2b

        li      a0, 0
        ret

        .data
        .balign 16384
lag_atomics:
        .space  5 * WAY_STRIDE
