# The macro hold reserve of syn/pnr_hold.tcl, sourced before global routing in the same step, ends
# before the global route's constraints are written.
if {[llength [macro_clock_pins]] > 0} {
  unset_clock_uncertainty -hold [macro_clock_pins]
}
