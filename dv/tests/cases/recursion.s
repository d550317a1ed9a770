# Recursion deeper than the return stack, direct and mutual
.org 0x80000000
main:
    alu
    call rec
    c.alu
    call ping
    j main

.org 0x80000100
rec:
    c.alu
    br rec_base exit=40
    alu
    call rec
rec_base:
    c.ret

.org 0x80000200
ping:
    alu
    c.br ping_done exit=20
    call pong
ping_done:
    ret

.org 0x80000300
pong:
    c.alu
    call ping
    ret
