# SLACK BY CORNER
# The stock final report gives the worst slack over both corners, so each corner is
# reported on its own here, from the extracted wires of the routed layout.
set check_file $::env(REPORTS_DIR)/6_checks.rpt
close [open $check_file w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $check_file a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -format end \
      -digits 1 >> $check_file
  }
}

# UNROUTED NETS
# A signal net with two pins or more and no wire.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set handle [open $check_file a]
puts $handle "nets $nets unrouted $unrouted"
close $handle
