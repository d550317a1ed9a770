# Indirect jumps and calls, returns from several call sites, coroutine switches
.org 0x80000000
main:
    jr case0,case1,case2 cycle
case0:
    alu
    j join
case1:
    c.alu
    c.alu
    j join
case2:
    alu
    c.j join
join:
    call first
    c.alu
    callr first,second period=0,1,1
    alu
    call routine
    c.alu
    poppush
    alu
    c.jr main,main2 period=0,0,1

.org 0x80000100
main2:
    call second
    j main

.org 0x80000200
first:
    c.alu
    ret

.org 0x80000300
second:
    alu
    c.ret

.org 0x80000400
routine:
    alu
    c.poppush
    c.alu
    ret
