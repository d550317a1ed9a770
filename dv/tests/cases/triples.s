# Correlated branch triples: the third outcome is a function of the first two
.org 0x80000000
main:
a1: br a1_end random
    alu
a1_end:
b1: c.br b1_end random
    c.alu
b1_end:
c1: br c1_end corr=a1^b1
    alu
c1_end:
a2: c.br a2_end bias=0.7
    c.alu
a2_end:
b2: br b2_end bias=0.4
    alu
b2_end:
c2: c.br c2_end corr=a2&b2
    alu
c2_end:
a3: br a3_end period=TTNTN
    alu
a3_end:
b3: br b3_end random
    c.alu
b3_end:
c3: br c3_end corr=!a3|b3
    alu
c3_end:
    j main
