set platform $env(FLOW_HOME)/platforms/ihp-sg13g2
set sram $env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set sdc [file dirname [file normalize [info script]]]/constraint.sdc

proc fail {message} {
  puts "FAIL sta: $message"
  exit 1
}

proc stamp {step} {
  puts [format "step %-24s %6d s" $step [expr {[clock seconds] - $::start}]]
}

proc design_figures {label} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set cells 0
  set macros 0
  set buffers 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    incr cells
    if {[$master getType] eq "BLOCK"} {
      incr macros
    }
    if {[string match "sg13g2_buf_*" [$master getName]]} {
      incr buffers
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
  puts [format "cells %s %d buffers %d macros %d area %.0f um2 (%.2f mm2)" \
    $label $cells $buffers $macros $area [expr {$area / 1e6}]]
}

# Unit of an instance: its first named child of the core, generate indices dropped
proc unit_of {name} {
  set top [lindex [split $name /] 0]
  if {![string match "u_core.*" $top]} {
    return top
  }
  foreach part [split [string range $top 7 end] .] {
    if {[string match "u_*" $part]} {
      return [string range $part 2 end]
    }
  }
  return core
}

set start [clock seconds]

# LOAD
if {![info exists env(ODB)] || ![file exists $env(ODB)]} {
  fail "no synthesized database (set ODB to 1_synth.odb)"
}
read_db $env(ODB)
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $sram/RM_IHPSG13_1P_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_sdc $sdc
stamp load

# PORT CONSTRAINTS
source [file join [file dirname [file normalize [info script]]] port_delays.tcl]
set written [file join $env(TMPDIR) sgt_sta_[pid].sdc]
lassign [port_delays $written] ports missing
file delete $written
if {[llength $missing] > 0} {
  fail [lindex $missing 0]
}
puts "ports $ports constrained with min and max delays, clock clk_i"
check_setup -verbose -no_input_delay -no_output_delay -no_clock -loops
stamp ports

design_figures synthesized

# BUFFERING
# The design is not placed, so every instance sits at the origin and wires have no load. Buffer
# trees and sizing come from the Liberty slew, capacitance and fanout limits alone. The buffers that
# ABC inserted are removed first, as the flow does at floorplan.
set_max_fanout 24 [current_design]
remove_buffers
stamp remove_buffers
repair_design -pre_placement
stamp repair_design
design_figures buffered
if {[info exists env(BUFFERED_ODB)]} {
  write_db $env(BUFFERED_ODB)
}

# PATH GROUPS
set units [dict create]
foreach cell [all_registers -cells] {
  dict lappend units [unit_of [get_full_name $cell]] $cell
}
foreach unit [lsort [dict keys $units]] {
  group_path -name $unit -to [dict get $units $unit]
}
group_path -name outputs -to [all_outputs]
stamp groups

# SETUP AT THE SLOW CORNER
puts "units [llength [dict keys $units]]: [lsort [dict keys $units]]"
foreach unit [concat [lsort [dict keys $units]] outputs] {
  set paths [find_timing_paths -path_group $unit -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path $paths {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  set worst [find_timing_paths -path_group $unit -path_delay max -group_path_count 1]
  if {[llength $worst] == 0} {
    puts [format "unit %-14s no constrained path" $unit]
    continue
  }
  set path [lindex $worst 0]
  puts [format "unit %-14s slack %9.3f tns %12.3f failing %7d from %s to %s" $unit \
    [get_property $path slack] $tns [llength $paths] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
stamp units

# FAILING PATH FAMILIES
foreach unit [concat [lsort [dict keys $units]] outputs] {
  foreach path [find_timing_paths -path_group $unit -path_delay max -group_path_count 12 \
      -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0] {
    puts [format "path %-14s %9.3f from %s to %s" $unit [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

report_checks -path_delay max -group_path_count 1 -format full -fields {fanout cap slew} -digits 3
report_worst_slack -max -digits 3
report_wns -digits 3
report_tns -digits 3
stamp done

# LIBRARY WIRE LOAD
# The same buffered netlist with the library's default wire load model (1k), as a rough margin
# against the wires that placement adds.
set_wire_load_model -name 1k
foreach unit [concat [lsort [dict keys $units]] outputs] {
  set worst [find_timing_paths -path_group $unit -path_delay max -group_path_count 1]
  if {[llength $worst] > 0} {
    puts [format "wireload %-14s slack %9.3f" $unit [get_property [lindex $worst 0] slack]]
  }
}
stamp wireload
