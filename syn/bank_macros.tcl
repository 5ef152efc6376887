# ==============================================================================
# bank_macros.tcl : macro array of the 64-slot bank floorplan
# ==============================================================================

# Each column of the word RAM keeps its four rows stacked, so that a read
# bit's row multiplexer sits near all four of its macros. Every macro pin is
# on the left edge, so each column has its channel on its left.

# ==============================================================================
# Grid, in microns from the core origin
# ==============================================================================

# Macro origins sit on multiples of the M4 track pitch (0.048 um), which
# puts the macro pins on tracks, and of the site and row sizes
set grid_x       0.432
set grid_y       2.160

# Word RAM in two bands of ten columns, below and above the beat buffer
set word_pitch_x 30.240
set word_pitch_y 36.720
set word_left    21.600
set word_bands   {25.920 248.400}
set band_columns 10

# Beat buffer in one row
set buffer_pitch_x 12.096
set buffer_left    21.600
set buffer_y       200.880

# ==============================================================================
# Placement
# ==============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

proc place_at {inst x y} {
  global dbu core grid_x grid_y
  set master     [$inst getMaster]
  set location_x [expr {round([$core xMin] + [snap $x $grid_x] * $dbu)}]
  set location_y [expr {round([$core yMin] + [snap $y $grid_y] * $dbu)}]
  if {$location_x + [$master getWidth] > [$core xMax] ||
      $location_y + [$master getHeight] > [$core yMax]} {
    error "bank_macros.tcl: [$inst getName] does not fit in the core"
  }
  $inst setOrient R0
  $inst setLocation $location_x $location_y
  $inst setPlacementStatus FIRM
}

set placed 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp {^u_ram\..*g_row\\?\[([0-9]+)\\?\]\.g_column\\?\[([0-9]+)\\?\]} $name -> row column]} {
    set band [expr {$column / $band_columns}]
    set x [expr {$word_left + ($column % $band_columns) * $word_pitch_x}]
    set y [expr {[lindex $word_bands $band] + $row * $word_pitch_y}]
  } elseif {[regexp {^u_buffer\..*g_column\\?\[([0-9]+)\\?\]} $name -> column]} {
    set x [expr {$buffer_left + $column * $buffer_pitch_x}]
    set y $buffer_y
  } else {
    error "bank_macros.tcl: no place for macro $name"
  }
  place_at $inst $x $y
  incr placed
}

puts "bank_macros.tcl: placed $placed macros"
