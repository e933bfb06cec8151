# Slack of each corner, counts, area and unrouted nets of the finished layout, for the
# results table

set channel [open [file join $::env(REPORTS_DIR) 6_summary.rpt] w]

# Worst and total slack, setup and hold, at each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {side label} {max setup min hold} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $side]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $side]]
    puts $channel [format "slack %s %s worst %.1f total %.1f" $corner $label $worst $total]
  }
}

# Cells and macros, without fillers, taps and other physical-only cells
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units / $units}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units / $units}]
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "cell_area %.1f" $cell_area]
puts $channel [format "macro_area %.1f" $macro_area]
puts $channel [format "core_area %.1f" $core_area]
puts $channel [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# Signal and clock nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted_nets $unrouted"
close $channel
