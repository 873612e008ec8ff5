# The whole synthesized netlist is timed as mapped, with the buffers and sizes that ABC chose, an
# ideal clock and no wire capacitance. remove_buffers and repair_design did not finish on the 2.2
# million cells of the Central build, so the netlist is not buffered again here. This leaves out the
# fanout and slew repair of the flow, the wires and clock tree of placement, and hold fixing, so a
# negative hold slack here is a list of paths for the clock tree step to pad, and a setup path that
# passes here can still fail once its wires are placed.
set platform $env(FLOW_HOME)/platforms/ihp-sg13g2
set sram $env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set script_dir [file dirname [file normalize [info script]]]
set corners {slow fast}
set checks {setup max hold min}
set families 12

proc fail {message} {
  puts "FAIL sta: $message"
  exit 1
}

proc memory {field} {
  set file [open /proc/self/status]
  set kb 0
  foreach line [split [read $file] \n] {
    regexp "^$field:\\s+(\\d+) kB" $line -> kb
  }
  close $file
  return [expr {$kb / 1024}]
}

proc stamp {step} {
  puts [format "step %-16s %6d s  rss %6d MB  peak %6d MB" $step \
    [expr {[clock seconds] - $::start}] [memory VmRSS] [memory VmHWM]]
}

proc design_figures {} {
  set buffers [llength [get_cells -hierarchical -filter {ref_name =~ sg13g2_buf_*}]]
  set macros [llength [get_cells -hierarchical -filter {ref_name =~ RM_IHPSG13_*}]]
  set area [expr {[rsz::design_area] * 1e12}]
  puts [format "cells %d buffers %d macros %d area %.0f um2 (%.2f mm2)" \
    [sta::network_leaf_instance_count] $buffers $macros $area [expr {$area / 1e6}]]
}

# Unit of an instance: its first u_ scope below u_core, generate scopes skipped
proc unit_of {name} {
  set parts [split $name /.]
  set unit top
  if {[lindex $parts 0] eq "u_core"} {
    set parts [lrange $parts 1 end]
    set unit core
  }
  foreach part [lrange $parts 0 end-1] {
    if {[string match "u_*" $part]} {
      return [string range $part 2 end]
    }
  }
  return $unit
}

# Bus bits, generate copies and flop type suffixes folded into one name
proc family_of {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub -all {\$_[A-Z0-9_]+_(/|$)} $name {\1} name
  return $name
}

# Units of the cells a path passes, in path order
proc path_units {path} {
  set units {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return $units
}

proc endpoints {path} {
  list [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]
}

set start [clock seconds]

# LOAD
if {![info exists env(ODB)] || ![file exists $env(ODB)]} {
  fail "no synthesized database (set ODB to 1_synth.odb)"
}
define_corners {*}$corners
# The flow's fast cell library is characterized at -40 C and the macros' at -55 C.
read_liberty -corner slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach corner $corners {
  foreach lib [glob $sram/RM_IHPSG13_1P_*_${corner}_*.lib] {
    read_liberty -corner $corner $lib
  }
}
stamp liberty
read_db $env(ODB)
stamp read_db
# SDC names a scratch copy of the constraints for testing this script. The build is timed with
# syn/constraint.sdc, and the log names the file that was read.
set sdc $script_dir/constraint.sdc
if {[info exists env(SDC)]} {
  set sdc $env(SDC)
}
puts "sdc $sdc"
read_sdc $sdc
stamp read_sdc
# PARASITICS=placement times a placed database with the wires that placement estimates, and without
# it the netlist has no wires at all. The reset synchronizer drives every flop's asynchronous reset
# through one net that only placement buffers, so recovery and removal are timed only when placed.
set placed [expr {[info exists env(PARASITICS)] && $env(PARASITICS) eq "placement"}]
if {$placed} {
  source $platform/setRC.tcl
  estimate_parasitics -placement
  puts "parasitics placement, recovery and removal timed"
  stamp parasitics
} else {
  set sta_recovery_removal_checks_enabled 0
  puts "parasitics none, recovery and removal left to placement"
}
design_figures
stamp figures

# PORT CONSTRAINTS
source $script_dir/port_delays.tcl
set written [file join $env(TMPDIR) sgt_sta_[pid].sdc]
lassign [port_delays $written] ports missing
file delete $written
foreach message $missing {
  puts "FAIL sta: $message"
}
if {[llength $missing] > 0} {
  exit 1
}
puts "ports $ports constrained with min and max delays, clock clk_i"
if {![check_setup -verbose -no_input_delay -no_output_delay -no_clock -loops -generated_clocks]} {
  fail "check_setup found unclocked registers, loops or ports without delays, listed above"
}
stamp ports

# PATH GROUPS
set units [dict create]
foreach cell [all_registers -cells] {
  dict lappend units [unit_of [get_full_name $cell]] $cell
}
foreach unit [dict keys $units] {
  group_path -name $unit -to [dict get $units $unit]
}
group_path -name outputs -to [all_outputs]
puts "units [dict size $units]: [lsort [dict keys $units]]"
stamp groups

# SLACK PER UNIT AND CORNER
# A unit's line gives its worst path, the sum of its negative endpoint slacks and their count.
# Groups the search makes of its own (the clock group, asynchronous checks) are reported too, so
# that the totals cover every endpoint. A search frees the paths of the one before, so a path's
# figures are read before the next search.
foreach corner $corners {
  foreach {check delay} $checks {
    set worst ""
    set tns 0.0
    set failing 0
    foreach group [lsort [lsearch -all -inline -not [sta::path_group_names] unconstrained]] {
      set paths [find_timing_paths -corner $corner -path_delay $delay -path_group [list $group] \
        -group_path_count 1]
      if {[llength $paths] == 0} {
        puts [format "unit %s %s %-16s none" $corner $check $group]
        continue
      }
      set path [lindex $paths 0]
      set slack [get_property $path slack]
      set ends [endpoints $path]
      set group_tns 0.0
      set group_failing 0
      foreach end [find_timing_paths -corner $corner -path_delay $delay -path_group [list $group] \
          -group_path_count 100000000 -endpoint_path_count 1 -slack_max 0] {
        set end_slack [get_property $end slack]
        if {$end_slack < 0} {
          set group_tns [expr {$group_tns + $end_slack}]
          incr group_failing
        }
      }
      puts [format "unit %s %s %-16s slack %9.3f tns %12.3f failing %7d from %s to %s" \
        $corner $check $group $slack $group_tns $group_failing {*}$ends]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      set tns [expr {$tns + $group_tns}]
      incr failing $group_failing
    }
    if {$worst eq ""} {
      fail "no $check path at the $corner corner"
    }
    puts [format "total %s %s slack %.3f tns %.3f failing %d" $corner $check $worst $tns $failing]
    stamp "$corner $check"
  }
}

# REGISTER TO REGISTER
# The margin of syn/sta.sh is the largest loss of this figure from the netlist as mapped to the
# routed unit, so it is printed beside the worst slack on all paths. A unit without registers
# (sgt_coinc_compare) has no such path.
source $script_dir/register_paths.tcl
set worst [worst_register_path slow]
if {$worst eq ""} {
  puts "register slow setup none"
} else {
  puts [format "register slow setup slack %.3f from %s to %s" [get_property $worst slack] \
    {*}[endpoints $worst]]
}
stamp register

# WORST PATH FAMILIES
# The worst 2,000 endpoints of each group are searched, and each family is given by its worst path
# and the number of those endpoints it holds.
foreach {corner check delay} {slow setup max fast hold min} {
  set family_slack [dict create]
  set family_units [dict create]
  set count [dict create]
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 2000 \
      -endpoint_path_count 1 -sort_by_slack] {
    lassign [endpoints $path] from to
    set key [list [family_of $from] [family_of $to]]
    if {![dict exists $family_slack $key]} {
      dict set family_slack $key [get_property $path slack]
      dict set family_units $key [path_units $path]
    }
    dict incr count $key
  }
  set rank 0
  foreach key [lrange [dict keys $family_slack] 0 [expr {$families - 1}]] {
    puts [format "family %s %s %2d slack %9.3f endpoints %6d from %s to %s units %s" $corner \
      $check [incr rank] [dict get $family_slack $key] [dict get $count $key] {*}$key \
      [join [dict get $family_units $key] ,]]
  }
}
stamp families

report_checks -corner slow -path_delay max -format full_clock -fields {fanout cap slew} -digits 3
report_checks -corner fast -path_delay min -format full_clock -fields {fanout cap slew} -digits 3
stamp reports

# RUN START
# The registered run start latches every statistics counter, so its worst path and the loads of the
# buffered net are given for comparison with the unit timed alone.
set run_start [lmap cell [get_cells -quiet *u_ctrl/*run_start*] {get_full_name $cell}]
if {[llength $run_start] == 0} {
  puts "run_start none matched"
}
foreach name $run_start {
  set paths [find_timing_paths -from [get_cells $name] -corner slow -path_delay max]
  if {[llength $paths] == 0} {
    puts "run_start $name no path"
    continue
  }
  set path [lindex $paths 0]
  set loads 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output"} {
      set loads [expr {max($loads, [llength [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin]]] - 1)}]
    }
  }
  puts [format "run_start %s slack %.3f to %s points %d widest_fanout %d" $name \
    [get_property $path slack] [get_full_name [get_property $path endpoint]] \
    [llength [get_property $path points]] $loads]
  # report_checks would search again, which takes minutes on the whole build, so the paths found
  # above are printed with its options
  set options {-fields {fanout cap slew} -digits 3}
  sta::parse_report_path_options report_checks options full 0
  sta::report_path_ends $paths
}
stamp run_start

# LIBRARY WIRE LOAD
# A rough second figure for the netlist as mapped with the library's default wire load model (1k) on
# every net. Nets of a million cells are longer than this model assumes, so the figure is not a pass
# or fail.
if {$placed} {
  exit 0
}
set_wire_load_model -name 1k
foreach {corner check delay} {slow setup max fast hold min} {
  set worst ""
  foreach group [lsort [lsearch -all -inline -not [sta::path_group_names] unconstrained]] {
    set paths [find_timing_paths -corner $corner -path_delay $delay -path_group [list $group] \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "wireload %s %s %-16s slack %9.3f" $corner $check $group $slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  puts [format "wireload total %s %s slack %.3f" $corner $check $worst]
}
stamp wireload
