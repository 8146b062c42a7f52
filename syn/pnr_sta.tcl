# Layout timing at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the parasitics of the final report
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}

set summary [open $::env(REPORTS_DIR)/pnr_corners.txt w]
puts $summary "design $::env(DESIGN_NAME)"

# Count cells, macros and area
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "area_um2 [format %.1f $area]"

# Count signal nets with pins but no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

# Write worst slack and failing endpoints per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [sta::worst_slack -$delay -corner $corner]
    set failing [llength [find_timing_paths -corner $corner -path_delay $delay \
      -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]]
    puts $summary "corner $corner ${check}_ws_ps [format %.1f $worst] ${check}_failing $failing"
    puts "pnr-sta: $::env(DESIGN_NAME) corner $corner $check worst slack [format %.1f $worst] ps, $failing failing"
  }
  report_checks -corner $corner -path_delay min_max -group_path_count 10 \
    -endpoint_path_count 1 -fields {slew cap fanout} -digits 1 \
    > $::env(REPORTS_DIR)/pnr_paths_$corner.txt
}
close $summary
