# Runs at the end of the flow's final report, on the routed design with extracted parasitics.
set report [open $::env(REPORTS_DIR)/6_pnr_check.rpt w]

# PORT CONSTRAINTS
source [file join [file dirname [file normalize [info script]]] port_delays.tcl]
lassign [port_delays $::env(REPORTS_DIR)/6_pnr_check.sdc] ports missing
foreach message $missing {
  puts $report $message
}
set unconstrained [llength $missing]
puts $report "ports $ports missing delays $unconstrained"

# ROUTING
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $report "unrouted net [$net getName]"
    }
  }
}
puts $report "nets $signal_nets unrouted $unrouted"

# SIZE
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match sg13g2_decap_* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
puts $report [format "cells %d area %.0f um2 core %.1f x %.1f um" $cells $area \
  [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "slack %s %s %.3f from %s to %s" $corner $check \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

# REGISTER TO REGISTER
# The margin table of the layout notes compares this with the same figure of the netlist as mapped.
source [file join [file dirname [file normalize [info script]]] register_paths.tcl]
foreach corner $::env(CORNERS) {
  set path [worst_register_path $corner]
  if {$path eq ""} {
    puts $report "register slack $corner setup none"
    continue
  }
  puts $report [format "register slack %s setup %.3f from %s to %s" $corner \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# FAILING ENDPOINTS
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 10 \
        -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max -0.0001] {
      puts $report [format "failing %s %s %.3f from %s to %s" $corner $check \
        [get_property $path slack] [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}
close $report
