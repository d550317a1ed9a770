# Start-up for QEMU user mode: run main, exit with its status

    .section .text.start, "ax"
    .globl _start
_start:
    # Set the global pointer before any gp-relative access
    .option push
    .option norelax
    la gp, __global_pointer$
    .option pop

    # Run main and pass its result to the Linux exit call
    call main
    li a7, 93
    ecall

    # Exit never returns
1:  j 1b
