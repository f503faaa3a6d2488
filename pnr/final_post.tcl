# Unit summary for the layout report

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set summary [open $::env(REPORTS_DIR)/unit_summary.rpt w]

# Count logic cells and macros, leaving out taps, fill and decap
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {[string match "CORE*" $type] && $type ne "CORE_SPACER" && $type ne "CORE_WELLTAP"} {
    incr cells
  } else {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" $cell_area]
puts $summary [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $summary "unrouted $unrouted"
close $summary

# Write the worst and every failing endpoint of each corner
set timing_file $::env(REPORTS_DIR)/unit_timing.rpt
set channel [open $timing_file w]
close $channel
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $timing_file a]
    puts $channel "corner $corner $check worst"
    close $channel
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1 >> $timing_file
    set channel [open $timing_file a]
    puts $channel "corner $corner $check failing"
    close $channel
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 100000 \
      -slack_max 0 >> $timing_file
  }
}

# List ports without both delays and endpoints without a check
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  > $::env(REPORTS_DIR)/unit_constraints.rpt
