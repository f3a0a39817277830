# Bursts of stores over many lines, each ended by a FENCE, with lines that evict one another

#define ROUNDS 24

        .text
        .globl  main
main:
        la      a0, buffer
        li      t1, 0x4000
        add     a1, a0, t1
        add     a1, a1, t1
        li      a2, ROUNDS
1:      andi    t0, a2, 7
        slli    t0, t0, 3
        add     t2, a0, t0
        add     t3, a1, t0
        .irp    line, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
        sd      a2, \line * 64(t2)
        .endr
        fence   rw, rw
        .irp    line, 0, 1, 2, 3
        sw      a2, \line * 64 + 4(t3)
        sd      a2, \line * 64(t2)
        .endr
        fence   w, w
        ld      t4, 0(t3)
        ld      t5, 0(t2)
        addi    a2, a2, -1
        bnez    a2, 1b
        li      a0, 0
        ret

        .data
        .balign 4096
buffer:
        .space  0x8000 + 1024
