# The macro hold reserve of syn/pnr_hold.tcl ends before the global route's constraints are written.
set macro_clock_pins [get_pins -quiet -of_objects [get_cells -quiet -filter "is_memory"] \
  -filter "direction == input && is_clock"]
if {[llength $macro_clock_pins] > 0} {
  unset_clock_uncertainty -hold $macro_clock_pins
}
