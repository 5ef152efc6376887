# ==============================================================================
# constraint.sdc : one clock at 575 MHz with port delays
# ==============================================================================

# The flow reads the period for ABC from the clk_period line, so keep its name
set clk_period 1739

# Each side of a unit boundary gets half of the period. No driving cell,
# input transition or output load is set, so the halves fit one clock only for
# a path with ideal port edges and no wire between the two units.
# The hold margin that a receiver assumes at its inputs is supplied by the
# driver at its outputs, so the two checks compose across the boundary.
set input_max  [expr {$clk_period * 0.50}]
set input_min  [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.50}]
set output_min [expr {-$input_min}]

# The reset comes from one register through the distribution tree above the
# unit. It takes a fifth of the period there, and the unit keeps the rest for
# its own tree and for the gating of its handshake outputs.
set reset_max  [expr {$clk_period * 0.20}]
set reset_min  $input_min

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# ==============================================================================
# Port delays
# ==============================================================================

set reset_inputs [get_ports -quiet i_rst_n]
set data_inputs  {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] ne "i_rst_n" } {
    lappend data_inputs $port
  }
}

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
set_input_delay  -clock core_clock {*}$reference -max $reset_max  $reset_inputs
set_input_delay  -clock core_clock {*}$reference -min $reset_min  $reset_inputs
set_output_delay -clock core_clock {*}$reference -max $output_max [all_outputs]
set_output_delay -clock core_clock {*}$reference -min $output_min [all_outputs]
