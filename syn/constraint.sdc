# ==============================================================================
# constraint.sdc : one clock at 575 MHz with port delays
# ==============================================================================

set clock_period 1739
set input_max    [expr {$clock_period * 0.30}]
set input_min    [expr {$clock_period * 0.05}]
set output_max   [expr {$clock_period * 0.30}]
set output_min   [expr {$clock_period * 0.05}]

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock core_clock -max $input_max  $data_inputs
set_input_delay  -clock core_clock -min $input_min  $data_inputs
set_output_delay -clock core_clock -max $output_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]
