# Store-set merge. One body holds store S1 (short late chain), store S2 (long late chain) and loads
# L1 and L2, with addresses given per phase:
#   phase 1: L2 reads S2's doubleword, so S2 and L2 form a set
#   phase 2: L1 reads S1's doubleword, so S1 and L1 form another set
#   phase 3: L1 reads S2's doubleword; both already have sets, which merge
# Each phase should cost one violation and no more

#define PHASE_ITERATIONS 40

        .text
        .globl  main
main:
        mv      s6, ra
        la      s7, ss_lines
        ld      t1, 0(s7)
        ld      t1, 64(s7)
        ld      t1, 128(s7)
        ld      t1, 192(s7)
        ld      t1, 256(s7)
        ld      t1, 320(s7)
        fence   rw, rw
        li      a1, 1

        # phase 1: S1 -> z, S2 -> y, L1 <- w, L2 <- y
        addi    s1, s7, 0
        addi    s2, s7, 64
        addi    s3, s7, 128
        addi    s4, s7, 64
        li      s5, PHASE_ITERATIONS
1:      call    body
        addi    s5, s5, -1
        bnez    s5, 1b

        # phase 2: S1 -> x, S2 -> y, L1 <- x, L2 <- v
        addi    s1, s7, 192
        addi    s3, s7, 192
        addi    s4, s7, 256
        li      s5, PHASE_ITERATIONS
2:      call    body
        addi    s5, s5, -1
        bnez    s5, 2b

        # phase 3: L1 <- y
        addi    s3, s7, 64
        li      s5, PHASE_ITERATIONS
3:      call    body
        addi    s5, s5, -1
        bnez    s5, 3b

        mv      ra, s6
        li      a0, 0
        ret

body:
        mv      t0, s1
        .rept   8
        addi    t0, t0, 0
        .endr
        sd      a1, 0(t0)
        mv      t2, s2
        .rept   20
        addi    t2, t2, 0
        .endr
        sd      a1, 0(t2)
        ld      t1, 0(s3)
        ld      t3, 0(s4)
        add     a1, a1, t1
        add     a1, a1, t3
        ret

        .data
        .balign 64
ss_lines:
        .space  384
