# Failed allocations for both slots of one commit.
#
# Three taken pushers, a two-slot pusher and the owner or the victim run in
# every 305-bit round, on blocks that share every TAGE index and the T1 to T5
# tags. The pushers keep the shared slot-0 entries taken and the two-slot
# pusher keeps the shared slot-1 entries not taken. The owner and the victim
# are not taken in slot 0, where the loop predictor overrides TAGE once
# confident, and taken in slot 1, and they differ in PC bit 30 only, so in T6
# their tags differ. The owner runs in three rounds of four and holds both T6
# entries of the row with useful counters that the victim round takes down by
# one. Each taken bit is followed by copies whose folds cancel at every width
# from 8 to 12, as in useful_reset. The copies sit in BTB sets away from the
# cluster, because an eviction there would drop the branches that are taken
# only once.
.org 0x80000000
.entry a1

.org 0x00024100
a1: c.br .next T
    c.j copy1
.org 0x00034180
a2: c.br .next T
    c.j copy2
.org 0x00054280
a3: c.br .next T
    c.j copy3
.org 0x00044200
pair: c.br .next first
    c.br .next first
    c.j sel

.org 0x80000100
sel: c.jr owner,victim period=0,0,0,1

.org 0x00004000
owner: c.br .next first
    c.br .next T
    c.j copy4
.org 0x80014080
victim: c.br .next first
    c.br .next T
    c.j copy4

.org 0x80002000
copy1:
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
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
    .at 12
    c.br .next first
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
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.j a2
.org 0x80003000
copy2:
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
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
    .at 12
    c.br .next first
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
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.j a3
.org 0x80005000
copy3:
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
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
    .at 12
    c.br .next first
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
    c.br .next first
    c.br .next first
    c.j pair
.org 0x80004800
copy4:
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.br .next first
    c.br .next first
    c.br .next first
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
    .at 12
    c.br .next first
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
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.j a1

