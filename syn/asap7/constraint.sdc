# Timing constraints for Petropolis-BDM, ASAP7 units (ps)

set clock_period 1666
set input_max [expr {0.40 * $clock_period}]
set input_min 20
set output_max [expr {0.40 * $clock_period}]
set output_min 20

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 30 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock core_clock -max $input_max $data_inputs
set_input_delay -clock core_clock -min $input_min $data_inputs
set_output_delay -clock core_clock -max $output_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]
