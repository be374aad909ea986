# Figures of the finished layout in a fixed form, one per line, with
# slacks per corner in picoseconds. check_reports.py reads them.
set report_path $::env(REPORTS_DIR)/signoff.rpt
set out [open $report_path w]

puts $out "unit $::env(DESIGN_NAME)"

# PORT CLOCK
# The latency of the port clock is taken again from the routed tree.
foreach line [port_latency_align] {
  puts $out $line
}

# SLACKS
foreach corner $::env(PORT_CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check side} {setup max hold min} {
    set wns [expr {1e12 * [sta::worst_slack_scene $scene $side]}]
    set tns [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene $side]}]
    puts $out [format "slack %s %s worst %.2f total %.2f" $corner $check $wns $tns]
  }
}

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set logic_cells 0
set physical_cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {$type eq "BLOCK"} {
    incr macros
    set cell_area [expr {$cell_area + $area}]
  } elseif {[string match CORE_* $type] || [string match ENDCAP* $type]} {
    incr physical_cells
  } else {
    incr logic_cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts $out [format "cells logic %d macros %d physical %d" $logic_cells $macros $physical_cells]
puts $out [format "area cells %.1f die %.1f" $cell_area $die_area]

# ROUTED NETS
# A signal net with two or more pins must carry wires.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $out "nets routed $routed unrouted $unrouted"

close $out
