# Start-up code for the test programs

        .section .text.init, "ax", @progbits
        .globl  _start
_start:
        .option push
        .option norelax
        la      gp, __global_pointer$
        .option pop
        la      sp, stack_top
        call    main

        # exit(a0)
        li      a7, 93
        ecall
1:      j       1b

        .section .bss.stack, "aw", @nobits
        .balign 64
        .space  16384
stack_top:
