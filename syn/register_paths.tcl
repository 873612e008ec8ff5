# Worst setup path between registers at one corner, or an empty string when there is none.
proc worst_register_path {corner} {
  if {[llength [all_registers -cells]] == 0} {
    return ""
  }
  set worst ""
  foreach path [find_timing_paths -corner $corner -path_delay max -group_path_count 1 \
      -from [all_registers -clock_pins] -to [all_registers -data_pins]] {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  return $worst
}
