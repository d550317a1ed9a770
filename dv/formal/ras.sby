# Return stack ownership: when a new block takes a queue entry's slot and
# snapshot in s2, no stack position, no link or snapshot of a live entry and
# no commit in u1 or u2 still names that entry.
# The queue harness of ftq.sby drives the stack with 4 entries, and the stack
# holds 4 committed entries. k-induction closes at depth 4 with the lemmas of
# the harness, which bound every position to an older pushing entry or to a
# commit whose push has not landed. Four entries let an index be reused after
# a commit while older entries still link to each other, and the committed
# stack wraps at four as it does at sixteen.
# The cover task reaches a settling commit and a second takeover of one entry.
# The faults task drops the lemmas and checks 18 cycles, enough for a block to
# push, commit and have its index taken again.

[tasks]
prove
cover
faults

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
faults: mode bmc
faults: depth 18

[engines]
smtbmc yices

[script]
read_slang --top dbp_ras_formal dbp_pkg.sv dbp_ram_1r1w.sv dbp_ftq.sv dbp_ras.sv dbp_ftq_formal.sv dbp_ras_formal.sv
prep -top dbp_ras_formal
faults: chformal -assert -remove dbp_ras_formal/l_* dbp_ras_formal/*.l_*
cover: chformal -cover -remove dbp_ras_formal/u_queue.*

[files]
../../rtl/dbp_pkg.sv
../../rtl/common/dbp_ram_1r1w.sv
../../rtl/dbp_ftq.sv
../../rtl/dbp_ras.sv
dbp_ftq_formal.sv
dbp_ras_formal.sv
