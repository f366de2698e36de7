set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set block [ord::get_db_block]

proc physical_only {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      return 0
    }
  }
  return 1
}

# CELLS AND AREA
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[physical_only $master]} continue
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# ROUTED NETS
set signal_nets 0
set routed_nets 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } else {
    lappend open_nets [$net getName]
  }
}

set handle [open $report_file w]
puts $handle "== area"
puts $handle "standard cells $cells"
puts $handle "macros $macros"
puts $handle [format "standard cell area %.1f" $cell_area]
puts $handle [format "macro area %.1f" $macro_area]
puts $handle [format "core area %.1f" $core_area]
puts $handle [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $handle "== nets"
puts $handle "signal nets $signal_nets"
puts $handle "routed nets $routed_nets"
foreach name [lrange $open_nets 0 49] {
  puts $handle "unrouted $name"
}
close $handle

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "== $check $corner"
    close $handle
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -fields {fanout} -digits 2 >> $report_file
  }
}
