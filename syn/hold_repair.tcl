# HOLD REPAIR
# The stock repair after the clock tree stops at its buffer limit on units with
# thousands of port bits, so hold is repaired again with a larger share of buffers.
repair_timing -hold -hold_margin 0 -max_buffer_percent 40
