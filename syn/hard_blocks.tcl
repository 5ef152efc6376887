# ==============================================================================
# hard_blocks.tcl : hard-block instances without parameters
# ==============================================================================

# The slang front end gives a black-box instance the parameters and generate
# indices of the module's body, and the netlist reader of OpenROAD takes no
# parameter on an instance, so every one of them is removed
set dump_file $::env(OBJECTS_DIR)/hard_block_cells.txt
foreach block $::env(SYNTH_BLACKBOXES) {
  tee -q -o $dump_file dump t:$block
  set handle [open $dump_file r]
  set names [dict create]
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $handle]] {
    dict set names $name 1
  }
  close $handle
  foreach name [dict keys $names] {
    setparam -unset $name t:$block
  }
}
