# Desert-BPU timing constraints

# Times are in picoseconds, the unit of the ASAP7 cell libraries
set clock_port clk_i
set reset_port rst_ni
set clock_period 1739

# Share of the period used outside the block on each side of a port
set port_share_max 0.30
set port_share_min 0.05

create_clock -name $clock_port -period $clock_period [get_ports $clock_port]

# Time the ports against a virtual clock of the same period. Layout gives it
# the arrival of the clock tree at the registers as its latency, as
# neighbouring blocks with a like tree would see. Against the ideal edge,
# hold repair padded every input by the whole tree latency.
set port_clock ${clock_port}_ports
create_clock -name $port_clock -period $clock_period

# Time data pins only. The reset is timed once placement has buffered it
# (syn/reset_timing.tcl), because its unbuffered fanout would dominate every
# estimate before then.
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports $reset_port]]

set_input_delay -max [expr {$port_share_max * $clock_period}] -clock $port_clock $data_inputs
set_input_delay -min [expr {$port_share_min * $clock_period}] -clock $port_clock $data_inputs
set_output_delay -max [expr {$port_share_max * $clock_period}] -clock $port_clock [all_outputs]
set_output_delay -min [expr {$port_share_min * $clock_period}] -clock $port_clock [all_outputs]
