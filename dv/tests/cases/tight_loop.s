# Two blocks that jump to each other, held by the micro-BTB
.org 0x80000000
main:
    alu
    c.alu
    alu
    j second

.org 0x80000100
second:
    c.alu
    alu
    c.j main
