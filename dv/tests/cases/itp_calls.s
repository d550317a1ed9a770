# Indirect calls whose returns come back through the return stack: calls
# through jalr with either link register, compressed ones, nested ones, and
# calls on the wrong path of a random branch
.org 0x80000000
main:
    callr fa,fb,fc period=0,1,2,1
    c.alu
    c.callr fa,fc random
    j second

.org 0x80000100
second:
    br skip bias=0.5
    jalr ra a5 fb,fc cycle
skip:
    c.jalr fa
    j third

.org 0x80000200
third:
    alu
    jalr t0 a2 fd,fb period=0,0,1
    j main

.org 0x80001000
fa:
    alu
    callr fb,fc random
    ret
.org 0x80001100
fb:
    c.alu
    ret
.org 0x80001202
fc:
    alu
    c.ret
.org 0x80001304
fd:
    alu
    jalr zero t0
