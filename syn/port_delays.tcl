# Signal ports other than clk_i and the min and max input or output delays they lack, from the
# constraints in force as written by write_sdc to the given file. Returns the port count and a list of
# messages, one per missing delay.
proc port_delays {written} {
  write_sdc -no_timestamp $written
  set file [open $written]
  set constraints [dict create]
  foreach line [split [read $file] \n] {
    # A delay that differs between edges is written once per edge.
    set pattern {^set_(input|output)_delay \S+ -clock \S+ \S+ (-(rise|fall) )?-(min|max) .*get_ports \{(.+)\}\]$}
    if {[regexp $pattern $line -> direction -> edge delay port]} {
      foreach transition [expr {$edge eq "" ? {rise fall} : $edge}] {
        dict set constraints $port $direction $delay $transition 1
      }
    }
  }
  close $file

  set ports 0
  set missing {}
  foreach term [[ord::get_db_block] getBTerms] {
    set name [$term getName]
    set io [string tolower [$term getIoType]]
    if {$name eq "clk_i" || [$term getSigType] in {POWER GROUND}} {
      continue
    }
    incr ports
    foreach delay {min max} {
      foreach transition {rise fall} {
        if {![dict exists $constraints $name $io $delay $transition]} {
          lappend missing "port $name has no $delay $io delay on the $transition edge"
        }
      }
    }
  }
  return [list $ports $missing]
}
