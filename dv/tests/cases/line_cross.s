# Ten blocks in a ring, each ending with a 4-byte jump across the end of its line
.entry hop0

.org 0x80002020
hop0:
    .at 15
    j hop1

.org 0x80002160
hop1:
    .at 15
    j hop2

.org 0x800022a0
hop2:
    .at 15
    j hop3

.org 0x800023e0
hop3:
    alu
    br hop7 random
    .at 15
    j hop4

.org 0x80002520
hop4:
    .at 15
    j hop5

.org 0x80002660
hop5:
    .at 15
    j hop6

.org 0x800027a0
hop6:
    .at 15
    j hop7

.org 0x800028e0
hop7:
    .at 15
    j hop8

.org 0x80002a20
hop8:
    .at 15
    j hop9

.org 0x80002b60
hop9:
    .at 15
    j hop0
