# Two neighbouring loads of one doubleword per iteration, predicted on both decode lanes

#define COUNT 6144
#define PASSES 2
#define STEP 0x9E3779B97F4A7C15

        .text
        .globl  main
main:
        la      a0, array
        li      t0, COUNT
        li      t1, STEP
        mv      t2, t1
1:      sd      t2, 0(a0)
        add     t2, t2, t1
        addi    a0, a0, 8
        addi    t0, t0, -1
        bnez    t0, 1b

        li      s1, PASSES
        li      s0, 0
2:      la      a0, array
        li      t3, COUNT * 8
        add     a1, a0, t3
3:      ld      t0, 0(a0)
        ld      t4, 0(a0)
        addi    a0, a0, 8
        add     s0, s0, t0
        add     s0, s0, t4
        bne     a0, a1, 3b
        addi    s1, s1, -1
        bnez    s1, 2b

        # twice the sum of k * STEP for k = 1..COUNT, PASSES times
        li      t0, COUNT * (COUNT + 1) * PASSES
        li      t1, STEP
        mul     t0, t0, t1
        sub     a0, s0, t0
        snez    a0, a0
        ret

        .bss
        .balign 64
array:  .space  COUNT * 8
