set clk_name core_clock
set clk_port_name clk_i
set clk_period 10.417
set input_delay_max 2.0
set input_delay_min 0.5
set output_delay_max 2.0
set output_delay_min 0.5

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 0.2 [get_clocks $clk_name]

set_input_delay -max $input_delay_max -clock $clk_name [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

# The reset is asynchronous and released through a synchronizer.
set_false_path -from [get_ports rst_ni]
# Choke, error, spill and release inputs are asynchronous and enter through two-flop synchronizers.
# A unit top may have none of them.
set async_ports [get_ports -quiet {choke_i* error_i* spill_start_i spill_stop_i eb_release_i}]
if {[llength $async_ports] > 0} {
  set_false_path -from $async_ports
}
