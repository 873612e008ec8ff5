# The flow's repair_timing stops with an error once its hold buffers pass 20% of the instances,
# and the flow has no variable for that limit. In the register files every flop keeps its value
# through a gate from its own output, and each of these loops needs a hold buffer for the 0.2 ns
# margin, so the limit is raised for the clock tree and global route steps. The margin and the
# constraints are as set.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
}
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 60
}
