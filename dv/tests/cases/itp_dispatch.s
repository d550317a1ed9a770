# Interpreter dispatch through one indirect jump. The handlers hold jumps, an
# indirect call and a return but no conditional branch, so the direction
# history never changes. The next opcode follows from the three before it,
# and opcode 0 is the commonest at 5 in 12.
.org 0x80000000
.entry dispatch
dispatch:
    alu
    jr op0,op1,op2,op3 period=0,1,0,2,0,3,1,2,0,0,3,2

# Handlers whose path bits are 0, 2, 1 and 3
.org 0x80001000
op0:
    alu 2
    j dispatch

.org 0x80001040
op1:
    c.alu
    j far
op1_back:
    alu
    j dispatch

.org 0x80001080
op2:
    alu
    callr leaf
    c.alu
    j dispatch

.org 0x800010c0
op3:
    c.alu 3
    c.j dispatch

.org 0x80002000
far:
    alu
    j op1_back

.org 0x80003000
leaf:
    c.alu
    ret
