# MACRO PLACEMENT
# The twenty table memories, five copies of four, stand in two rows of ten,
# one along the bottom and one along the top of the core, each memory at the
# right end of its slot so that the pin column on its left edge faces a free
# channel. The memory's M4 power stripes run 48 nm from that edge, level with
# many pins, and a via dropped onto such a pin from M5 shorts to the stripe.
# The pin column is therefore put halfway between two M5 tracks and M5 is
# blocked above it, which leaves M4 from the left as the only way in.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set memories {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend memories $inst
  }
}
set memories [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $memories]

# SLOTS
set edge_gap 1.0
set per_row [expr {([llength $memories] + 1) / 2}]
set x_low [expr {double([$core xMin]) / $dbu}]
set y_low [expr {double([$core yMin]) / $dbu}]
set x_high [expr {double([$core xMax]) / $dbu}]
set y_high [expr {double([$core yMax]) / $dbu}]
set slot_width [expr {($x_high - $x_low) / $per_row}]

# TRACK GRID
# M4 and M5 tracks sit at 12 nm plus a multiple of 48 nm, and the pin centers
# sit 12 nm in from the memory's left edge and on that pitch from its lower
# edge. A y on the 48 nm grid puts every pin on an M4 track, and an x offset
# by 24 nm from the grid puts the pin column between M5 tracks.
set pitch 0.048
set blockage_half_width 0.060

proc floor_to {value step} {
  return [expr {floor($value / $step + 1e-6) * $step}]
}

set m5 [$tech findLayer M5]
set count 0
foreach inst $memories {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set slot [expr {$count % $per_row}]
  set right [expr {$x_low + ($slot + 1) * $slot_width - $width - $edge_gap}]
  set x [expr {[floor_to $right [expr {9 * $pitch}]] + $pitch / 2}]
  if {$count < $per_row} {
    set y [floor_to [expr {$y_low + $edge_gap + $pitch}] $pitch]
  } else {
    set y [floor_to [expr {$y_high - $edge_gap - $height}] $pitch]
  }
  set x [format %.3f $x]
  set y [format %.3f $y]
  set name [string map {[ {\[} ] {\]}} [$inst getName]]
  place_macro -macro_name $name -location [list $x $y] -orientation R0

  # M5 over the pins
  odb::dbObstruction_create $block $m5 \
    [expr {round(($x - $blockage_half_width) * $dbu)}] [expr {round($y * $dbu)}] \
    [expr {round(($x + $blockage_half_width) * $dbu)}] [expr {round(($y + $height) * $dbu)}]
  incr count
}
