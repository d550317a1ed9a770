# Desert-BPU timing constraints

# Times are in picoseconds, the unit of the ASAP7 cell libraries
set clock_port clk_i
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

# Time every input against the port clock. The reset input clears only the
# two flops of the reset synchronizer, so it takes the data inputs' budget.
# The wide reset net is the synchronizer's output, timed from clk_i.
set_input_delay -max [expr {$port_share_max * $clock_period}] -clock $port_clock [all_inputs -no_clocks]
set_input_delay -min [expr {$port_share_min * $clock_period}] -clock $port_clock [all_inputs -no_clocks]
set_output_delay -max [expr {$port_share_max * $clock_period}] -clock $port_clock [all_outputs]
set_output_delay -min [expr {$port_share_min * $clock_period}] -clock $port_clock [all_outputs]

# Prefetch and miss-queue ports
set probe_inputs [get_ports {ic_bpu_probe_ready_i ic_bpu_probe_rsp_valid_i ic_bpu_probe_rsp_i*}]
set miss_inputs [get_ports {ic_bpu_miss_valid_i ic_bpu_miss_i*}]
set fill_inputs [get_ports {l2_bpu_fill_valid_i l2_bpu_fill_i*}]
set handshake_inputs [get_ports {l2_bpu_req_ready_i ic_bpu_refill_ready_i ic_bpu_inval_valid_i}]
set request_outputs [get_ports {bpu_l2_req_valid_o bpu_l2_req_o*}]
set cache_outputs [get_ports {bpu_ic_probe_valid_o bpu_ic_probe_o* bpu_ic_miss_ready_o
  bpu_l2_fill_ready_o bpu_ic_refill_valid_o bpu_ic_refill_o* bpu_ic_inval_ready_o}]

# The demand miss line and a missing probe response go through the 16 line
# compares of the miss queue in their own cycle, and the probe ready decides
# the scan's load, which enables the scan pointer and the FTQ read register.
# The read index is the clamped pointer and does not depend on the ready.
# These inputs keep the budget of the fetch-side inputs.
set_input_delay -max [expr {0.30 * $clock_period}] -clock $port_clock $probe_inputs
set_input_delay -max [expr {0.30 * $clock_period}] -clock $port_clock $miss_inputs

# A fill beat is checked against its entry's state and the request register
# before the skid buffer takes it, so it keeps the same budget
set_input_delay -max [expr {0.30 * $clock_period}] -clock $port_clock $fill_inputs

# The L2 request ready, the refill ready and the invalidation change the state
# of every entry and the choice of the next request in their own cycle
set_input_delay -max [expr {0.30 * $clock_period}] -clock $port_clock $handshake_inputs

# Hold on these inputs assumes a register of the cache or the L2 on a like
# clock tree, with only its clock-to-Q and a short wire before the port
set_input_delay -min [expr {0.05 * $clock_period}] -clock $port_clock \
  [concat $probe_inputs $miss_inputs $fill_inputs $handshake_inputs]

# The L2 request leaves straight from the request register, so the L2 gets
# half the period for its arbitration
set_output_delay -max [expr {0.50 * $clock_period}] -clock $port_clock $request_outputs

# The cache-side outputs pass a filter compare, the budget of free entries or
# the line table mux after their registers, and the readys are qualified by
# the synchronized reset, whose buffer tree is only known after placement.
# The cache gets 0.40 of the period for its tag read and refill write.
set_output_delay -max [expr {0.40 * $clock_period}] -clock $port_clock $cache_outputs

# Hold at the receiver is the same as on the fetch-side outputs
set_output_delay -min [expr {0.05 * $clock_period}] -clock $port_clock \
  [concat $request_outputs $cache_outputs]
