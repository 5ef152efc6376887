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

# Port delays are taken from the clock at a register of the unit, because
# the neighbouring units hang on the same clock tree. With ideal clocks this
# is the clock edge itself, and after clock tree synthesis it adds the same
# insertion delay at every corner that the unit's own registers see.
set reference {}
set flops [lsort [lmap cell [get_cells -quiet -filter "ref_name =~ DFF*"] {get_full_name $cell}]]
if { [llength $flops] > 0 } {
  set reference [list -reference_pin [get_pins [lindex $flops 0]/CLK]]
}

set_input_delay  -clock core_clock {*}$reference -max $input_max  $data_inputs
set_input_delay  -clock core_clock {*}$reference -min $input_min  $data_inputs
set_output_delay -clock core_clock {*}$reference -max $output_max [all_outputs]
set_output_delay -clock core_clock {*}$reference -min $output_min [all_outputs]
