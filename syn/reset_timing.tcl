# Reset timing after placement

# Constrain the reset input like the data inputs once it has been buffered
set reset_clock [get_clocks clk_i_ports]
set reset_period [get_property $reset_clock period]
set_input_delay -max [expr {0.30 * $reset_period}] -clock $reset_clock [get_ports rst_ni]
set_input_delay -min [expr {0.05 * $reset_period}] -clock $reset_clock [get_ports rst_ni]
