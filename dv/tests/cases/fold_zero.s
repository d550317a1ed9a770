# One branch repeating TTN, whose history folds to zero at T3's tag width
.org 0x80000000
main:
    alu
ttn:
    br ttn_next period=TTN
ttn_next:
    c.alu
    j main
