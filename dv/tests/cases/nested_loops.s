# Three nested loops with fixed trip counts
.org 0x80000000
main:
    alu
outer:
    c.alu
middle:
    alu
inner:
    c.alu
    c.br inner loop=4
    alu
    br middle loop=3
    c.alu
    br outer loop=7
    alu
    call counted
    j main

# Loop whose body spans two chunks
.org 0x80000200
counted:
    c.alu
body:
    alu
    alu
    alu
    alu
    alu
    c.alu
    alu
    alu
    alu
    br body loop=9
    ret
