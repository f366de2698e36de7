# MACRO PLACEMENT
# The twelve table memories stand in a row at the bottom and a row at the top
# of the core, each at the right end of its slot, so that the pins on its left
# edge face a free channel. The memory's own M4 power stripes start 48 nm from
# that edge, level with many of the pins. Such a pin is reached cleanly only by
# an M4 wire from the left, while a via dropped onto it from M5 shorts its
# enclosure to the stripe. The pin column is therefore set half an M5 track
# off the M5 grid, and M5 is blocked above it.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# Slots
set margin 1.0
set per_row [expr {([llength $macros] + 1) / 2}]
set core_x0 [expr {double([$core xMin]) / $dbu}]
set core_y0 [expr {double([$core yMin]) / $dbu}]
set core_x1 [expr {double([$core xMax]) / $dbu}]
set core_y1 [expr {double([$core yMax]) / $dbu}]
set pitch [expr {($core_x1 - $core_x0) / $per_row}]

# Track grid
# M4 and M5 tracks lie at 12 nm plus multiples of 48 nm, and every pin center
# of the memory lies 12 nm in from its left edge and on that grid from its
# lower edge. A y on the 48 nm grid therefore puts every pin on an M4 track,
# and an x 24 nm off that grid puts the pin column between two M5 tracks.
set track 0.048
set pin_blockage 0.060

proc snap {value step} {
  return [expr {floor($value / $step + 1e-6) * $step}]
}

set m5 [$tech findLayer M5]
set index 0
foreach inst $macros {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set row [expr {$index / $per_row}]
  set slot [expr {$index % $per_row}]
  set x [expr {[snap [expr {$core_x0 + ($slot + 1) * $pitch - $width - $margin}] [expr {9 * $track}]] + $track / 2}]
  if {$row == 0} {
    set y [snap [expr {$core_y0 + $margin + $track}] $track]
  } else {
    set y [snap [expr {$core_y1 - $margin - $height}] $track]
  }
  set x [format %.3f $x]
  set y [format %.3f $y]
  set name [string map {[ {\[} ] {\]}} [$inst getName]]
  place_macro -macro_name $name -location [list $x $y] -orientation R0

  # M5 above the pin column
  odb::dbObstruction_create $block $m5 \
    [expr {round(($x - $pin_blockage) * $dbu)}] [expr {round($y * $dbu)}] \
    [expr {round(($x + $pin_blockage) * $dbu)}] [expr {round(($y + $height) * $dbu)}]
  incr index
}
