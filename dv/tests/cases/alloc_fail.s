# Failed TAGE allocations in a stream of mispredictions.
#
# Four victim branches take turns. Their blocks share every TAGE index and
# the bimodal counter, and flips of PC bits 29 and 30 give them tags that
# differ in T5 and T6 only. The 240 filler bits before each victim keep the
# previous victim out of T5's history, and a copy of each victim's outcome
# nine bits later cancels it in every index. The victims that own no entry
# mispredict from T5 and find the T6 row held by a useful entry.
.org 0x80000000
main:
    jr v0,v1,v2,v3 cycle

.org 0x80001000
fill:
.rept 60
    .at 12
    c.br .next first
    c.br .next T
    c.br .next first
    c.br .next T
.endr
    j main

.org 0x80004000
v0: c.br .next T
    c.j r0
.org 0x80004020
r0:
.rept 2
    .at 12
    c.br .next first
    c.br .next T
    c.br .next first
    c.br .next T
.endr
    c.br .next corr=v0
    j fill

.org 0xc0014080
v1: c.br .next first
    c.j r1
.org 0xc00140a0
r1:
.rept 2
    .at 12
    c.br .next first
    c.br .next T
    c.br .next first
    c.br .next T
.endr
    c.br .next corr=v1
    j fill

.org 0x00024100
v2: c.br .next first
    c.j r2
.org 0x00024120
r2:
.rept 2
    .at 12
    c.br .next first
    c.br .next T
    c.br .next first
    c.br .next T
.endr
    c.br .next corr=v2
    j fill

.org 0x40034180
v3: c.br .next T
    c.j r3
.org 0x400341a0
r3:
.rept 2
    .at 12
    c.br .next first
    c.br .next T
    c.br .next first
    c.br .next T
.endr
    c.br .next corr=v3
    j fill
