# Chunks with three or four branches, so blocks are cut after the second slot
.org 0x80000000
main:
    c.br a period=TNN
    c.alu
a:
    c.br b period=NTN
    c.alu
b:
    c.br c period=NNT
    c.alu
c:
    br d period=TTNN
    c.alu
d:
    c.alu
    c.j next

.org 0x80000040
next:
    br e period=NNNT
    alu
e:
    c.br f period=NTNN
    alu
f:
    br main period=NNTNT
    alu
    j main
