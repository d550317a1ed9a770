# Sign-off figures of the routed layout

source $::env(DESIGN_DIR)/signoff.tcl
write_signoff 6_signoff.rpt rst_ni
