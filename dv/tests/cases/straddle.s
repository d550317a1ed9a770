# Four-byte instructions at offset 15, which belong to the chunk where they start
.org 0x80000000
main:
    .at 15
    alu
    c.alu
    .at 15
    br skip period=TNN
    alu
skip:
    .at 14
    alu
    .at 15
    j next

.org 0x80000400
next:
    .at 12
    c.alu
    .at 15
    call leaf
    c.alu
    .at 15
    c.br main period=NT
    j main

.org 0x800007e0
    .at 15
leaf:
    ret
