# Dependent loads around a 16-node ring that stays in the L1

#define RING_NODES 16
#define ITERATIONS 2048

        .text
        .globl  main
main:
        la      a0, ring
        mv      a1, a0
        li      a2, ITERATIONS
1:      ld      a0, 0(a0)
        ld      a0, 0(a0)
        ld      a0, 0(a0)
        ld      a0, 0(a0)
        ld      a0, 0(a0)
        ld      a0, 0(a0)
        ld      a0, 0(a0)
        ld      a0, 0(a0)
        addi    a2, a2, -1
        bnez    a2, 1b

        # 8 x ITERATIONS steps is a whole number of turns
        sub     a0, a0, a1
        snez    a0, a0
        ret

        # node k points to node (k + 5) mod 16, one cycle through all nodes
        .data
        .balign 64
ring:
        .set    node, 0
        .rept   RING_NODES
        .dword  ring + 8 * ((node + 5) % RING_NODES)
        .set    node, node + 1
        .endr
