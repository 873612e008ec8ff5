# Signal ports other than clk_i and the min and max input or output delays they lack, from the
# constraints in force as written by write_sdc to the given file. Returns the port count and a list of
# messages, one per missing delay.
proc port_delays {written} {
  write_sdc -no_timestamp $written
  set file [open $written]
  set constraints [dict create]
  foreach line [split [read $file] \n] {
    if {[regexp {^set_(input|output)_delay \S+ -clock \S+ \S+ -(min|max) .*get_ports \{(.+)\}\]$} \
        $line -> direction delay port]} {
      dict set constraints $port $direction $delay 1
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
      if {![dict exists $constraints $name $io $delay]} {
        lappend missing "port $name has no $delay $io delay"
      }
    }
  }
  return [list $ports $missing]
}
