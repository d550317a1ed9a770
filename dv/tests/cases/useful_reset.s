# Useful-counter reset in a burst of mispredictions.
#
# Every round runs three pushers, then the owner or the victim, all on blocks
# that share every TAGE index and the bimodal counter. The owner and the victim
# are always taken and differ in PC bit 30 only, so in T6 their tags differ.
# Each taken bit is followed by copies at offsets 9 to 42 whose folds cancel
# at every width from 8 to 12, so the 77-bit round leaves the same T1 to T5
# history for every block of the cluster. The pushers keep T5 not taken, the
# owner holds the T6 row with a useful entry, and each victim round fails to
# allocate.
.org 0x80000000
.entry p0

.org 0x00024100
p0: c.br .next first
    c.j p1
.org 0x00034180
p1: c.br .next first
    c.j p2
.org 0x00044200
p2: c.br .next first
    c.j sel

.org 0x80000100
sel: c.jr owner,victim period=0,0,1,0,1,0,1,0,1

.org 0x00004000
owner: c.br .next T
    c.j copy
.org 0x80014080
victim: c.br .next T
    c.j copy

# Copies of the taken bit, then 31 not-taken bits
.org 0x80002000
copy:
.rept 2
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
.endr
    .at 12
    c.br .next T
    c.br .next T
    c.br .next T
    c.br .next T
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next first
    c.br .next T
    c.br .next T
    .at 12
    c.br .next first
    c.br .next T
    c.br .next T
    c.br .next first
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next T
    c.br .next T
    c.br .next T
    .at 12
    c.br .next T
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next T
    c.br .next first
    c.br .next first
.rept 7
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
.endr
    .at 12
    c.br .next first
    c.j p0
