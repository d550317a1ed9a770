# Register port: no transfer is taken in reset, and PSLVERR is raised
# exactly on unmapped addresses.
# k-induction closes at depth 3. A transfer spans a setup and an access
# cycle, and the lemma l_capture_matches carries the setup capture through
# any number of wait cycles, so no longer window is needed.
# The cover task reaches every cover point within 8 cycles, which shows that
# the assumptions leave these cases open.
# The faults task drops the lemmas and checks 6 cycles, enough for a transfer
# in the first cycles out of reset.

[tasks]
prove
cover
faults

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8
faults: mode bmc
faults: depth 6

[engines]
smtbmc yices

[script]
read_slang --top dbp_regs_formal dbp_pkg.sv dbp_rst_sync.sv dbp_regs.sv dbp_regs_formal.sv
prep -top dbp_regs_formal
faults: chformal -assert -remove dbp_regs_formal/l_* dbp_regs_formal/*.l_*

[files]
../../rtl/dbp_pkg.sv
../../rtl/common/dbp_rst_sync.sv
../../rtl/dbp_regs.sv
dbp_regs_formal.sv
