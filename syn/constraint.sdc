# ==============================================================================
# constraint.sdc : one clock at 575 MHz with port delays
# ==============================================================================

# The flow reads the period for ABC from the clk_period line, so keep its name
set clk_period 1739
set input_max  [expr {$clk_period * 0.30}]
set input_min  [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# ==============================================================================
# Port delays
# ==============================================================================

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock core_clock -max $input_max  $data_inputs
set_input_delay  -clock core_clock -min $input_min  $data_inputs
set_output_delay -clock core_clock -max $output_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]
