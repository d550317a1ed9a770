# Two mispredicted conditional branches in one block.
#
# The loop branch opens its block and two random branches in the loop body
# keep TAGE from counting the iterations. At each exit the loop predictor
# overrides TAGE, so the block runs on to the random branch in slot 1, and a
# commit often finds both slots mispredicted by TAGE.
.org 0x80000000
main:
    alu
head:
    c.alu
    br skip1 random
    c.alu
skip1:
    br skip2 random
    c.alu
skip2:
    j tail

.org 0x80000100
tail:
    c.br head loop=12
    c.br far random
    c.alu
far:
    c.alu
    j main
