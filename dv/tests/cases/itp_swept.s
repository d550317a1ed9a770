# An indirect jump at 0x80000000, whose ITP tags in T1 to T4 are 0 while the
# global and path histories are empty. No conditional branch adds history,
# and every taken target has address bits 8:1 clear, so the path stays 0.
.org 0x80000000
main:
    alu
    jr near,far cycle
    c.alu

.org 0x80000200
near:
    alu
    j main

.org 0x80000400
far:
    c.alu
    alu
    j main
