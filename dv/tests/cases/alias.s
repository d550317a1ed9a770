# Chunks 0x80000000 and 0xc0004000 share a BTB set and tag, so each sees
# the other's branches at offsets where it has none
.org 0x80000000
main:
    alu
    alu
    c.alu
    c.alu
    j far

.org 0x80000020
back:
    alu
    alu
    j main

.org 0xc0004000
far:
    c.alu
    c.alu
    c.alu
    alu
    alu
    c.alu
    .at 15
    c.alu
    c.alu
    c.alu
    c.alu
    c.alu
    alu
    j back
