# A fixed-count loop whose body holds a random branch, with a random indirect
# jump behind the loop branch in its chunk. The loop predictor takes the exit,
# which TAGE misses, so the exit block reaches the jump and its commit often
# allocates in TAGE for the branch and in the ITP for the jump.
.org 0x80000000
main:
head:
    c.br skip random
    c.alu
skip:
    alu
    j tail

.org 0x80000100
tail:
    br head loop=12
    jr t0,t1,t2 random

.org 0x80001000
t0: alu
    j main
.org 0x80001042
t1: c.alu
    j main
.org 0x80001084
t2: alu 2
    c.j main
