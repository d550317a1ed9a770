# Failed allocations for both slots of one commit.
#
# Two pushers, a two-slot pusher and the owner or the victim run in every
# 229-bit round, on blocks that share every TAGE index and the T1 to T5 tags.
# The pushers are taken, so the shared slot-0 entries predict taken. The
# two-slot pusher is not taken in both slots, keeps the shared slot-1 entries
# not taken and owns the T6 slot-0 entry. The owner and the victim are not
# taken in slot 0, where the loop predictor overrides TAGE once confident, and
# taken in slot 1, and they differ in PC bit 30 only, so in T6 their tags
# differ. The owner holds the T6 slot-1 entry. Each taken bit is followed by
# copies whose folds cancel at every width from 8 to 12, as in useful_reset,
# so every victim round fails to allocate in T6 for both slots.
.org 0x80000000
.entry a1

.org 0x00024100
a1: c.br .next T
    c.j copy1
.org 0x00034180
a2: c.br .next T
    c.j copy2
.org 0x00044200
pair: c.br .next first
    c.br .next first
    c.j sel

.org 0x80000100
sel: c.jr owner,victim period=0,0,1,0,1,0,1,0,1

.org 0x00004000
owner: c.br .next first
    c.br .next T
    c.j copy3
.org 0x80014080
victim: c.br .next first
    c.br .next T
    c.j copy3

# Copies of the taken bit, then 31 not-taken bits
.org 0x80002000
copy1:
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
    c.j a2

# Copies of the taken bit, then 31 not-taken bits
.org 0x80003000
copy2:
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
    c.br .next first
    c.br .next first
    c.br .next first
    .at 12
    c.br .next first
    c.j pair

# Copies of the taken bit, then 31 not-taken bits
.org 0x80004000
copy3:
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
    c.j a1
