# A function pointer that takes one of eight targets at random
.org 0x80000000
main:
    alu
    callr f0,f1,f2,f3,f4,f5,f6,f7 random
    c.alu
    j main

.org 0x80001000
f0: c.alu
    ret
.org 0x80001040
f1: alu
    ret
.org 0x80001080
f2: c.alu
    c.ret
.org 0x800010c0
f3: alu
    c.ret
.org 0x80001100
f4: c.alu 2
    ret
.org 0x80001140
f5: alu 2
    ret
.org 0x80001180
f6: c.alu
    alu
    ret
.org 0x800011c0
f7: alu
    c.alu
    c.ret
