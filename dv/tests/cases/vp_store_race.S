# A zero-stride load whose doubleword an older store of the same iteration writes, in every sixteenth
# iteration. The load's address waits on three ALU results and the store on two, so with a long ALU
# latency the store commits after the load was predicted and before it reads the cache. The stored
# value changes every 2^SHIFT iterations, so most predictions made before the store commits are still
# right. Iterations without a store leave the store buffer empty for the prefetch that fills the
# value table. The stores are sixteen iterations apart because a store to the doubleword that is
# still in the STQ with its address withholds the prediction, and with a store every fourth
# iteration one always was.

#define COUNT 1024
#define SHIFT 6
#define BLOCKS (COUNT >> SHIFT)

        .text
        .globl  main
main:
        la      a0, cell
        li      a1, 0
        li      a2, COUNT
        li      s0, 0
        li      t2, 0
1:      andi    t3, a1, 15
        bnez    t3, 2f
        srli    t0, a1, SHIFT
        sd      t0, 0(a0)
        # the previous load's value is added after the store, so the store need not wait for it
2:      add     s0, s0, t2
        and     t1, a1, zero
        or      t1, t1, zero
        add     t1, t1, a0
        ld      t2, 0(t1)
        addi    a1, a1, 1
        bne     a1, a2, 1b
        add     s0, s0, t2

        # each block of 2^SHIFT loads reads its block number
        li      t0, (1 << SHIFT) * BLOCKS * (BLOCKS - 1) / 2
        ld      t1, 0(a0)
        li      t2, BLOCKS - 1
        sub     t0, s0, t0
        sub     t1, t1, t2
        or      a0, t0, t1
        snez    a0, a0
        ret

        .data
        .balign 64
cell:   .dword  0
        .space  56
