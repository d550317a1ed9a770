# Fetch target queue of 4 entries with the prediction stages that the stage
# checker asserts: pointer order, nothing lost or duplicated, progress after
# a redirect and after the commit that frees a full queue, and the meta that
# each commit trains with.
# k-induction closes at depth 4 with the lemmas of the harness, which tie the
# reference queue to the pointers, stages and start offsets of the design,
# and its copy of the enables and ITP meta to the design's meta memory.
# The memories are mapped to flops, because the induction over the meta
# memory as an array did not finish in four minutes.
# Four entries hold a full queue, its last entry kept for a corrected block,
# and a rollback that frees more than one entry. Every rule of the queue is
# written in the index width, so more entries add no new case.
# The cover task reaches a full queue, each progress case and a commit that
# trains the ITP within 13 cycles.
# The faults task drops the lemmas and checks 16 cycles, enough to fill the
# queue and redirect or commit its entries.

[tasks]
prove
cover
faults

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 13
faults: mode bmc
faults: depth 16

[engines]
smtbmc --nomem yices

[script]
read_slang -G MetaCheck=1 --top dbp_ftq_formal dbp_pkg.sv dbp_ram_1r1w.sv dbp_ftq.sv dbp_ftq_formal.sv
prep -top dbp_ftq_formal
faults: chformal -assert -remove dbp_ftq_formal/l_* dbp_ftq_formal/*.l_*

[files]
../../rtl/dbp_pkg.sv
../../rtl/common/dbp_ram_1r1w.sv
../../rtl/dbp_ftq.sv
dbp_ftq_formal.sv
