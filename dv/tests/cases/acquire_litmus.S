# Acquire litmus: the agent writes agent_data_N and then sets agent_flag_N, while we spin on the
# flag with an acquire LR (rounds 0 to 7) or an acquire amoor (rounds 8 to 15) and then load the data.
# The data load must never return the value from before the agent's write

#define ROUNDS 8

        .text
        .globl  main
main:
        la      a0, agent_flag_0
        la      a1, agent_data_0
        li      a2, ROUNDS
        # bring each data line in first, from the other doubleword of the line
1:      ld      t4, 8(a1)
2:      lr.w.aq t0, (a0)
        beqz    t0, 2b
        ld      t1, 0(a1)
        addi    a0, a0, 64
        addi    a1, a1, 64
        addi    a2, a2, -1
        bnez    a2, 1b

        li      a2, ROUNDS
3:      ld      t4, 8(a1)
4:      amoor.w.aq t0, zero, (a0)
        beqz    t0, 4b
        ld      t1, 0(a1)
        addi    a0, a0, 64
        addi    a1, a1, 64
        addi    a2, a2, -1
        bnez    a2, 3b

        li      a0, 0
        ret

        .data
        .balign 64
        .irp    n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
        .globl  agent_flag_\n
agent_flag_\n:
        .word   1
        .balign 64
        .endr
        .irp    n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
        .globl  agent_data_\n
agent_data_\n:
        .dword  0x5eed000000000000 + \n * 0x10101, 0x1234
        .balign 64
        .endr
