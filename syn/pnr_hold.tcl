# HOLD BUFFER LIMIT
# The flow's repair_timing stops with an error once its hold buffers pass 20% of the instances,
# and the flow has no variable for that limit. In the register files every flop keeps its value
# through a gate from its own output, and each of these loops needs a hold buffer for the 0.2 ns
# margin, so the limit is raised for the clock tree and global route steps.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
}
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 60
}

# MACRO HOLD RESERVE
# In the source FIFO and the pending queue the SRAM inputs, whose slow-corner hold time is about
# 0.9 ns, lost up to 0.34 ns of hold slack from the global route estimate to the routed layout.
# Repair therefore sees 0.4 ns more hold uncertainty at the macro clock pins (0.6 ns in place of the
# clock's 0.2 ns), and syn/pnr_hold_end.tcl takes it off after global routing, so that the routed
# layout is timed with the constraints as written.
proc macro_clock_pins {} {
  return [get_pins -quiet -of_objects [get_cells -quiet -filter "is_memory"] \
    -filter "direction == input && is_clock"]
}
if {[llength [macro_clock_pins]] > 0} {
  set_clock_uncertainty -hold 0.6 [macro_clock_pins]
}
