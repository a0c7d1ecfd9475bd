# The virtual clock of the ports takes the arrival of clk at the registers as its
# source latency, from the floorplan on, so that port paths are timed against
# neighbours behind a tree like this one.
align_virtual_clocks -follow
