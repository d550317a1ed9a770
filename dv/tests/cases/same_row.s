# A random branch inside one chunk, so the block after each redirect reads
# the BTB set, bimodal row and TAGE rows that the loop's commits write
.org 0x80000000
main:
    c.alu
    c.br skip random
    c.alu 2
skip:
    c.alu
    c.br main bias=0.9
    c.alu
    c.j main
