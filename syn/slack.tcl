# ==============================================================================
# slack.tcl : slack, cells by unit, open nets and router DRC
# ==============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set routed [expr {![env_var_equals SLACK_STAGE synth]}]
if { $routed } {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set corners $::env(CORNERS)
} else {
  load_design 1_synth.odb 1_synth.sdc
  set corners WC

  # The flow buffers high-fanout nets at placement, and until then a register
  # with hundreds of loads, the reset among them, has a slew of nanoseconds.
  # The resizer adds those buffers here by fanout alone, with no wire load,
  # and the slack before them is printed too.
  set scene [sta::find_scene WC]
  set unbuffered [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  puts [format "slack WC setup before buffering %8.1f ps" $unbuffered]
  repair_design -pre_placement

  # An output driven straight from a register arrives before the hold margin
  # that the receiving unit assumes, and the flow pads it at clock tree
  # synthesis. The same padding is added here, and the slack before it is
  # printed too. A small unit with wide outputs needs more pads than the
  # resizer's default share of a fifth of its cells.
  set unpadded [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts [format "slack WC hold before padding %8.1f ps" $unpadded]

  # The resizer's hold repair ran for over half an hour on the full design
  # without ending its first pass, so a design that large is left unpadded
  # and judged on the hold of the paths that end at its registers and macros
  set padded [expr {[llength [[ord::get_db_block] getInsts]] < 200000}]
  if { $padded } {
    repair_timing -hold -max_buffer_percent 100
  } else {
    # Each search frees the paths of the one before, so read each at once
    set paths [find_timing_paths -scenes WC -path_delay min -to [all_registers -data_pins]]
    set inside_hold [get_property [lindex $paths 0] slack]
    set paths [find_timing_paths -scenes WC -path_delay min -to [all_outputs]]
    set outside_hold [get_property [lindex $paths 0] slack]
    puts [format "slack WC hold at registers %8.1f ps  at outputs %8.1f ps, unpadded" \
      $inside_hold $outside_hold]
  }
}

set failures {}

# ==============================================================================
# Worst paths
# ==============================================================================

foreach corner $corners {
  foreach delay {max min} {
    puts "\n=== worst $delay paths at $corner"
    report_checks -scenes $corner -path_delay $delay -group_path_count 3 \
      -fields {slew cap fanout} -digits 1
  }
}

# ==============================================================================
# Cells by unit and worst endpoints before placement
# ==============================================================================

if { !$routed } {
  # Units are kept as modules in synthesis, so the first level of an
  # instance name tells its unit
  set cells [dict create]
  set macros [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    set unit $::env(DESIGN_NAME)
    if { [regexp {^\\?(?:g_\w+\\?\[\d+\\?\]\.)?u_(\w+)/} [$inst getName] -> name] } {
      set unit inr_$name
    }
    dict incr cells $unit
    dict incr macros $unit [expr {[[$inst getMaster] isBlock] ? 1 : 0}]
  }
  if { [dict size $cells] == 0 } {
    lappend failures "no cells"
  }

  puts "\n=== cells by unit, with the RAM macros among them"
  set total 0
  set total_macros 0
  foreach unit [lsort [dict keys $cells]] {
    puts [format "cells %-12s %9d  macros %5d" $unit [dict get $cells $unit] \
      [dict get $macros $unit]]
    incr total [dict get $cells $unit]
    incr total_macros [dict get $macros $unit]
  }
  puts [format "cells %-12s %9d  macros %5d" total $total $total_macros]

  # One line per pair of register groups, with bit indices folded
  puts "\n=== worst paths at WC by register group"
  puts [format "%8s  %6s  %-64s  %s" slack levels startpoint endpoint]
  set path_ends [find_timing_paths -scenes WC -path_delay max -group_path_count 20000 \
    -endpoint_path_count 1 -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    lappend failures "no timed paths"
  }
  set shown [dict create]
  foreach path_end $path_ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set group [regsub -all {\[\d+\]} "$start $end" {[*]}]
    if { [dict exists $shown $group] || [dict size $shown] >= 30 } {
      continue
    }
    dict set shown $group 1

    set points [get_property $path_end points]
    set levels [expr {[get_property [get_property [lindex $points 0] pin] is_port] ? 0 : -1}]
    foreach point $points {
      set pin [get_property $point pin]
      if { [get_property $pin direction] eq "output" && ![get_property $pin is_port] } {
        incr levels
      }
    }
    puts [format "%8.1f  %6d  %-64s  %s" [get_property $path_end slack] $levels $start $end]
  }
}

# ==============================================================================
# Slack
# ==============================================================================

puts ""
foreach corner $corners {
  set scene [sta::find_scene $corner]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold  [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  if { !$routed && !$padded } {
    set hold $inside_hold
  }
  puts [format "slack %-2s setup %8.1f ps  hold %8.1f ps" $corner $setup $hold]
  if { $setup < 0 } {
    lappend failures "setup at $corner"
  }
  if { $hold < 0 } {
    lappend failures "hold at $corner"
  }
}

if { !$routed } {
  if { [llength $failures] == 0 } {
    puts "synth result: pass"
  } else {
    puts "synth result: fail ([join $failures {, }])"
  }
  exit
}

# ==============================================================================
# Cells and area
# ==============================================================================

# Fillers and tap cells are left out, and utilization is the cells' area over
# the core's
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP_PRE ENDCAP_POST} } {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "cells %d  area %.1f um2  utilization %.1f %%" $cell_count $cell_area \
  [expr {100.0 * $cell_area / $core_area}]]
if { [info exists ::env(VERILOG_TOP_PARAMS)] } {
  puts "parameters $::env(VERILOG_TOP_PARAMS)"
}

# ==============================================================================
# Open nets
# ==============================================================================

# A signal net with two or more pins and no wire was left unrouted
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr open_nets
    if { $open_nets <= 10 } {
      puts "open net [$net getName]"
    }
  }
}
puts "open nets $open_nets"
if { $open_nets > 0 } {
  lappend failures "open nets"
}

# ==============================================================================
# Router DRC
# ==============================================================================

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set handle [open $drc_file r]
  set drc_count [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  puts "router drc $drc_count"
  if { $drc_count > 0 } {
    lappend failures "router drc"
  }
} else {
  puts "router drc report missing"
  lappend failures "router drc report missing"
}

if { [llength $failures] == 0 } {
  puts "final result: pass"
} else {
  puts "final result: fail ([join $failures {, }])"
}
