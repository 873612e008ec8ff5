set platform $env(FLOW_HOME)/platforms/ihp-sg13g2
set sram $env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $sram/RM_IHPSG13_1P_512x64_c2_bm_bist_slow_1p08V_125C.lib
read_liberty $sram/RM_IHPSG13_1P_1024x64_c2_bm_bist_slow_1p08V_125C.lib
read_verilog $env(NETLIST)
link_design sgt_central
read_sdc [file dirname [info script]]/constraint.sdc
# Before placement only data pins are timed, because the reset tree is not buffered yet.
set_false_path -to [get_pins -hierarchical */RESET_B]
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 3
report_wns
report_tns
