# Nested loops with fixed trip counts, the inner one longer than T4's history
.org 0x80000000
main:
    alu
outer:
    c.alu
middle:
    alu
inner:
    c.alu
    c.br inner loop=90
    alu
    br middle loop=4
    c.alu
    br outer loop=3
    j main
