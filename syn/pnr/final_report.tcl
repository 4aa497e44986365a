# ==============================================================================
# final_report.tcl
# Slack per corner, area, counts and open nets
# ==============================================================================

set report_file $::env(REPORTS_DIR)/6_unit.rpt
set handle [open $report_file w]

proc worst_slack {delay corner} {
  set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
  if {$path eq ""} {
    return none
  }
  return [format %.3f [get_property $path slack]]
}

# slack
puts $handle "==== slack"
foreach corner {slow fast} {
  puts $handle [format "%-16s %s" "setup $corner" [worst_slack max $corner]]
  puts $handle [format "%-16s %s" "hold $corner" [worst_slack min $corner]]
}
puts $handle [format "%-16s %s" "tns setup" [format %.3f [sta::total_negative_slack_cmd max]]]
puts $handle [format "%-16s %s" "tns hold" [format %.3f [sta::total_negative_slack_cmd min]]]

# area
puts $handle "==== area"
set block [ord::get_db_block]
set core_area [expr {[[$block getCoreArea] area] / double([$block getDbUnitsPerMicron]) ** 2}]
set cell_area 0.0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set area [expr {[$master getWidth] * [$master getHeight] / double([$block getDbUnitsPerMicron]) ** 2}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
puts $handle [format "%-16s %.0f" "design area" $cell_area]
puts $handle [format "%-16s %.1f" "utilization" [expr {100.0 * $cell_area / $core_area}]]
puts $handle [format "%-16s %d" "cells" $cells]
puts $handle [format "%-16s %d" "macros" $macros]

# open nets
# A signal net with two or more pins and no wire was left unrouted.
puts $handle "==== routing"
set open_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $handle [format "%-16s %d" "unrouted nets" $open_nets]

# supply nets
# The check stops with an error at the first supply net that falls apart.
puts $handle "==== power"
set open_supplies 0
foreach supply {VDD VSS} {
  if {[catch {check_power_grid -net $supply -error_file $::env(REPORTS_DIR)/6_grid_$supply.rpt} message]} {
    puts "final_report.tcl: $supply: $message"
    incr open_supplies
  }
}
puts $handle [format "%-16s %d" "open supplies" $open_supplies]
close $handle
