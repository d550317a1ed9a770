# ITP allocation never overwrites an entry whose useful bit is set. The
# useful bits have 4 rows per table instead of 256. A commit meets the one
# before it on the same row or on another, and a useful-bit reset clears
# every row, so 4 rows hold every case of the forwarding.
# k-induction closes at depth 2. A commit decides its allocation in u2 from
# the useful bits it read in u1, one cycle earlier, and a_forward ties that
# read to the flops.
# The cover task reaches an allocation in every table. It runs 8 steps,
# because the LFSR seed picks the second shortest candidate for the first
# three decisions, so T1 is reached only at the fourth.
# The faults task drops the lemmas and checks 8 cycles, enough for one commit
# to set a useful bit and the next to allocate over it.

[tasks]
prove
cover
faults

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
faults: mode bmc
faults: depth 8

[engines]
smtbmc yices

[script]
read_slang --top dbp_itp_train_formal dbp_pkg.sv dbp_itp_train.sv dbp_itp_train_formal.sv
prep -top dbp_itp_train_formal
faults: chformal -assert -remove dbp_itp_train_formal/l_* dbp_itp_train_formal/*.l_*

[files]
../../rtl/dbp_pkg.sv
../../rtl/dbp_itp_train.sv
dbp_itp_train_formal.sv
