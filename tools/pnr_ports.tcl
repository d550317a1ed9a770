# Port timing against the clock tree

# Give the virtual clock of the port delays the arrival of the clock tree at
# the registers as its latency, and keep it so through every later step
align_virtual_clocks -follow
