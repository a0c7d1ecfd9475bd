lassign $argv top out_dir file_list platform_dir threads
set extra_defines [lrange $argv 5 end]
file mkdir $out_dir

# FILE LIST
# The simulators' list syntax: +incdir+, +define+, -f and one source a line.
proc read_list {path} {
  global sources includes defines
  set handle [open $path]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
        lappend includes {*}[split [string trimright $dirs +] +]
      } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
        lappend defines {*}[split [string trimright $names +] +]
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[info exists nested]} {
        unset nested
        read_list $word
      } else {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
set defines $extra_defines
read_list $file_list

# SLOW CORNER
set lib_dir $platform_dir/lib/NLDM
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}

# The macros are those that syn/models has a simulation model of. Their Liberty
# files come last because the first library sets the time unit.
set macros {}
foreach model [lsort [glob -nocomplain syn/models/*.sv]] {
  lappend macros [file rootname [file tail $model]]
}
set macro_libs {}
set macro_lefs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
  lappend macro_lefs $platform_dir/lef/$macro.lef
}

read_liberty {*}$cell_libs {*}$macro_libs
read_lef $platform_dir/lef/asap7_tech_1x_201209.lef \
  $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs
flow_source $platform_dir/setRC.tcl

# SETTINGS
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_thread_count $threads
set_reset_inputs rst_ni

# Registers keep their polarity so that the netlist can be checked against the RTL.
set_design_rules -same_polarity

# DESIGN
set read_options [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach name $defines {
  lappend read_options -define $name
}
read_rtl {*}$read_options {*}$sources
read_sdc syn/chb.sdc

# The stages guide the equivalence check of the layout's netlist.
if {[info exists ::env(SYN_STAGES)]} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_checks -path_count 20000 -slack_max 0 -format end > $out_dir/endpoints_all.txt
report_memories > $out_dir/memories.txt
write_register_record $out_dir/registers.tsv
write_netlist $out_dir/$top.v

# SUMMARY
# One tab-separated line: cells, macros among them, area, the worst slack by the
# layout estimate and its path, and the register groups of over 4,096 flops. The
# timing of the netlist as written (paths.txt) is left out, because its wide nets
# still wait for the buffers of layout.
proc read_text {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

set results [read_text $out_dir/results.txt]
if {![regexp -line {^cells (\d+)} $results -> cells]
    || ![regexp -line {^area ([\d.]+)} $results -> area]} {
  error "no cell count or area in $out_dir/results.txt"
}

set macro_count 0
foreach line [split [read_text $out_dir/cells.txt] "\n"] {
  if {[llength $line] == 3 && [lindex $line 2] in $macros} {
    incr macro_count [lindex $line 0]
  }
}

set worst ""
foreach {-> start end slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+): .*, slack (-?[\d.]+)$} [read_text $out_dir/estimate.txt]] {
  if {$worst eq "" || $slack < [lindex $worst 0]} {
    set worst [list $slack $start $end]
  }
}
if {$worst eq ""} {
  error "no timed path in $out_dir/estimate.txt"
}
lassign $worst slack start end

# A group is a register with its indexes taken out, under instances that keep theirs
# (u_ and g_ names), so a packed array that the memory limit does not see shows up.
array set group_bits {}
foreach line [split [read_text $out_dir/registers.tsv] "\n"] {
  lassign [split $line "\t"] source fate
  if {$fate ne "kept"} continue
  regexp {^((?:[ug]_\w+(?:\[\d+\])*\.)*)(.*)$} $source -> scope name
  regsub -all {\[\d+\]} $name {[]} name
  incr group_bits($scope$name)
}
set wide {}
foreach group [lsort [array names group_bits]] {
  if {$group_bits($group) > 4096} {
    lappend wide "$group ($group_bits($group))"
  }
}
if {$wide eq ""} {
  set wide -
}

# ENDPOINT GROUPS
# Endpoints below zero in endpoints_all.txt, grouped by the unit that starts the path and
# the register that ends it, indexes taken out, so that paths between units stand apart.
# That timing has no buffers on wide nets, so its slacks rank groups and no more.
proc unit_of {pin} {
  regsub -all {\[\d+\]} $pin {[]} pin
  if {[regexp {^((?:g_\w+\[\]\.)?u_\w+)\.} $pin -> unit]} {
    return $unit
  }
  if {[regexp {^[^./$]+$} $pin]} {
    return port
  }
  return top
}

array set group_worst {}
array set group_count {}
array set group_start {}
foreach {-> end_pin end_slack start_pin} [regexp -all -inline -line \
    {^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$} [read_text $out_dir/endpoints_all.txt]] {
  regsub -all {\[\d+\]} $end_pin {[]} register
  regsub {(\$_\w+)?/[^/]+$} $register {} register
  set key "[unit_of $start_pin] -> $register"
  if {![info exists group_worst($key)] || $end_slack < $group_worst($key)} {
    set group_worst($key) $end_slack
    set group_start($key) $start_pin
  }
  incr group_count($key)
}
set rows {}
foreach key [array names group_worst] {
  lappend rows [list $group_worst($key) $group_count($key) $key $group_start($key)]
}
set handle [open $out_dir/endpoint_groups.txt w]
puts $handle "worst\tendpoints\tstart unit -> end register\tworst start"
foreach row [lsort -real -index 0 $rows] {
  puts $handle [join $row "\t"]
}
close $handle

set handle [open $out_dir/summary.tsv w]
puts $handle [join [list $top $cells $macro_count $area [format %.0f $slack] $start $end \
  [join $wide ", "]] "\t"]
close $handle
