# A fixed-count loop whose body holds a random branch, so the history cannot
# count the iterations and wrong paths run through the loop branch
.org 0x80000000
main:
    alu
outer:
    c.alu
inner:
    c.alu
    br skip random
    alu
skip:
    c.alu
    br inner loop=23
    alu
    c.br outer loop=3
    j main
