# Branches with periodic patterns of several lengths
.org 0x80000000
main:
    br p1 period=TN
    alu
p1:
    c.br p2 period=TTN
    c.alu
p2:
    alu
    br p3 period=TTTTTTTN
    alu
p3:
    c.br p4 period=TTTTTTTTTTTTN
    alu
p4:
    br p5 period=NNNNNNNNT
    c.alu
p5:
    alu
    c.br p6 period=TNNTNNNT
    alu
p6:
    j main
