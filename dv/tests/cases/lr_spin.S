# Spin loops on locks that the agent holds at the start and releases later: LR/SC and amoswap

#define LR_ROUNDS 4
#define AMO_ROUNDS 4

        .text
        .globl  main
main:
        la      a0, agent_flag_0
        la      a2, shared_count
        li      t3, 1
        li      a1, LR_ROUNDS
1:      lr.w.aq t0, (a0)
        bnez    t0, 1b
        sc.w    t1, t3, (a0)
        bnez    t1, 1b
        ld      t4, 0(a2)
        addi    t4, t4, 1
        sd      t4, 0(a2)
        amoswap.w.rl zero, zero, (a0)
        addi    a0, a0, 64
        addi    a1, a1, -1
        bnez    a1, 1b

        li      a1, AMO_ROUNDS
2:      amoswap.w.aq t0, t3, (a0)
        bnez    t0, 2b
        ld      t4, 0(a2)
        addi    t4, t4, 1
        sd      t4, 0(a2)
        amoswap.w.rl zero, zero, (a0)
        addi    a0, a0, 64
        addi    a1, a1, -1
        bnez    a1, 2b

        li      a0, 0
        ret

        .data
        .irp    n, 0, 1, 2, 3, 4, 5, 6, 7
        .balign 64
        .globl  agent_flag_\n
agent_flag_\n:
        .word   0
        .endr
        .balign 64
shared_count:
        .dword  0
