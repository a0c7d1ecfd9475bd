# PORT DELAYS AT EACH CORNER
# A virtual clock takes one latency for every corner, but the tree of clk is nearly
# twice as deep at the slow corner as at the fast one. Timed against clk_io, a port path
# at one corner met a neighbour clocked as at the other, which cost thousands of hold
# buffers on the port bits and set hold against setup on paths from input to output.
# The port delays therefore count from the arrival of clk at one flop of the unit, which
# the timer takes from the tree at each corner. The first flop by name is taken, so that
# every run of a netlist picks the same one.
# The stage has no SDC_FILE, so the constraints are found beside this script.
read_sdc [file join [file dirname [file normalize [info script]]] chb.sdc]

set flops {}
foreach cell [get_cells -filter "ref_name =~ DFF*" [all_registers -rise_clock clk -cells]] {
  lappend flops [get_full_name $cell]
}
if {$flops eq {}} {
  error "no flop on clk for the port delays to count from"
}
set reference [get_pins -of_objects [get_cells [lindex [lsort $flops] 0]] -filter "is_clock == 1"]
puts "port delays count from [get_full_name $reference]"

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $::input_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $::input_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $::output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $::output_min -clock clk -reference_pin $reference [all_outputs]
