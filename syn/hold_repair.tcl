# HOLD REPAIR
# The stock repair after the clock tree stops at its buffer limit on units with
# thousands of port bits, so hold is repaired again with a larger share of buffers.
# Reaching that limit too is an error of repair_timing, which is caught so that the
# flow goes on and the final checks report what is left.
if {[catch {repair_timing -hold -hold_margin 0 -max_buffer_percent 40} message]} {
  puts "hold repair stopped: $message"
}
