# ==============================================================================
# place_blocks.tcl : hard blocks in rows from the core corner
# ==============================================================================

# The macro placer aligns a block to the tracks of one layer at a time and
# stops with MPL-0005 on a block whose pins sit on M5 and M7, whose tracks are
# 48 and 64 nm apart. Each block is placed exactly instead, at a multiple of
# 192 nm from the die origin, where the tracks of M4 to M7 meet those of the
# block, largest first and a halo from the core edge and from its neighbours.
# The placer's own variables share this scope, so the work is done in a proc.
proc snap { value step } {
  return [expr {($value + $step - 1) / $step * $step}]
}

proc place_blocks { } {
  set block [ord::get_db_block]
  set dbu   [$block getDbUnitsPerMicron]
  set step  [expr {round(0.192 * $dbu)}]
  set core  [$block getCoreArea]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr {round($halo_x * $dbu)}]
  set halo_y [expr {round($halo_y * $dbu)}]

  set macros {}
  foreach inst [find_macros] {
    set master [$inst getMaster]
    lappend macros [list $inst [$master getWidth] [$master getHeight]]
  }
  set macros [lsort -decreasing -integer -index 2 $macros]

  set x [expr {[$core xMin] + $halo_x}]
  set y [expr {[$core yMin] + $halo_y}]
  set row_height 0
  foreach macro $macros {
    lassign $macro inst width height
    if { [snap $x $step] + $width + $halo_x > [$core xMax] } {
      set x [expr {[$core xMin] + $halo_x}]
      set y [expr {$y + $row_height + 2 * $halo_y}]
      set row_height 0
    }
    set x [snap $x $step]
    set y_place [snap $y $step]
    if { $y_place + $height + $halo_y > [$core yMax] } {
      error "place_blocks: [$inst getName] does not fit in the core"
    }
    place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] \
      [expr {double($y_place) / $dbu}]] -orientation R0 -exact
    set x [expr {$x + $width + 2 * $halo_x}]
    set row_height [expr {max($row_height, $height + $y_place - $y)}]
  }
}

place_blocks
