set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set block [ord::get_db_block]

# CELL AND NET QUERIES
proc physical_only {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      return 0
    }
  }
  return 1
}

# Clock or clear pin source
proc control_source {iterm} {
  set net [$iterm getNet]
  while {$net ne "NULL"} {
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "INPUT"} {
        return "port [$bterm getName]"
      }
    }
    set driver ""
    foreach pin [$net getITerms] {
      if {[$pin isOutputSignal]} {
        set driver $pin
      }
    }
    if {$driver eq ""} {
      return "undriven net [$net getName]"
    }
    set inst [$driver getInst]
    set master [[$inst getMaster] getName]
    if {[string match TIE* $master]} {
      return "tie $master"
    }
    if {![regexp {^(BUF|INV|CKINV|HB)} $master]} {
      return "[$inst getName]/[[$driver getMTerm] getName]"
    }
    set net "NULL"
    foreach pin [$inst getITerms] {
      if {[$pin isInputSignal]} {
        set net [$pin getNet]
      }
    }
  }
  return "unconnected"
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

# CLOCK AND CLEAR PINS
# Equivalence is proved without looking for glitches on clocks and clears, so
# every clock pin must reach the clock port and every clear pin the reset
# synchronizer, the reset port or a tie cell through buffers and inverters alone.
set clock_sources [dict create]
set clear_sources [dict create]
foreach inst [$block getInsts] {
  foreach iterm [$inst getITerms] {
    set pin [[$iterm getMTerm] getName]
    if {$pin in {CLK clk rclk wclk}} {
      dict incr clock_sources [control_source $iterm]
    } elseif {$pin in {RESETN SETN}} {
      set source [control_source $iterm]
      if {$source eq "port rst_n" && ![string match u_rst_sync.* [$inst getName]]} {
        set source "port rst_n outside the synchronizer"
      }
      dict incr clear_sources $source
    }
  }
}

# REPORT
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
puts $handle "== controls"
dict for {source count} $clock_sources {
  puts $handle "clock pins from $source $count"
}
dict for {source count} $clear_sources {
  puts $handle "clear pins from $source $count"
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
