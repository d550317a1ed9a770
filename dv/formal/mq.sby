# Miss queue ownership: no two live entries that are neither stale nor
# retiring hold one line, a demand entry is freed or retires only through a
# refill of its last beat with the demand flag, and no beat of a line that
# was in flight at an invalidation reaches the cache.
# The queue has 4 entries and 2-bit lines, so a demand miss, two probe
# results and the write stage can all meet on one line with entries to
# spare, and the budget runs out. Beat data is one bit wide.
# The L2 is left free, with any ID, order, last flag and error, so the
# proof also covers the protocol errors. The cache keeps one demand miss per
# line and presents none for the line whose last beat it takes.
# k-induction closes at depth 6 with the lemmas of the harness, which tie the
# skid buffer to the entry states, keep demand lines unique and bound the
# budget. The engine is Boolector, because Yices did not get past 14 steps
# of the faults task in ten minutes.
# The cover task reaches a stale demand line at the skid buffer's head, a
# late merge and a full queue.
# The faults task drops the lemmas and checks 14 cycles, enough to open,
# issue, fill and refill a line with a merge or an invalidation in between.

[tasks]
prove
cover
faults

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20
faults: mode bmc
faults: depth 14

[engines]
smtbmc boolector

[script]
read_slang --top dbp_mq_formal dbp_pkg.sv dbp_mq.sv dbp_mq_formal.sv
prep -top dbp_mq_formal
faults: chformal -assert -remove dbp_mq_formal/l_* dbp_mq_formal/*.l_*

[files]
../../rtl/dbp_pkg.sv
../../rtl/dbp_mq.sv
dbp_mq_formal.sv
