# Post-synthesis timing at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports $::env(REPORTS_DIR)
set corner WC

# Count cells and macros
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  } else {
    incr cells
  }
}

# Buffer the high-fanout nets
# A synthesized net drives every load directly, so a pipeline enable with
# thousands of loads shows a transition of nanoseconds. Build the buffer trees
# that placement would build, sized for the libraries' slew and capacitance
# limits. Wires are not estimated before placement.
repair_design -pre_placement
set buffers [expr {[llength [[ord::get_db_block] getInsts]] - $cells - $macros}]

# Write the summary
set worst [sta::worst_slack -max -corner $corner]
set failing [llength [find_timing_paths -corner $corner -path_delay max \
  -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]]
set summary [open $reports/sta_summary.txt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "buffers $buffers"
puts $summary "worst_setup_slack_ps [format %.1f $worst]"
puts $summary "failing_endpoints $failing"
close $summary
puts "sta: $::env(DESIGN_NAME) cells $cells macros $macros buffers $buffers worst setup slack [format %.1f $worst] ps"

# Write the failing endpoints and the worst paths
report_checks -corner $corner -path_delay max -slack_max 0 \
  -group_path_count 100000 -endpoint_path_count 1 -format end \
  > $reports/sta_endpoints.txt
report_checks -corner $corner -path_delay max -group_path_count 2000 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 \
  > $reports/sta_paths.txt

# Report the cache read path of the top
# The data-store banks feed their SECDED decoders and the reorder buffer's
# rotation in the cycle that loads the release register, so the path is
# reported on its own. A design without both ends fails here.
if {$::env(DESIGN_NAME) eq "fsh_top"} {
  set banks [get_cells -quiet u_hot/*u_macro]
  set release [get_cells -quiet u_rob/rob_deq_piece*]
  if {[llength $banks] == 0 || [llength $release] == 0} {
    error "sta: cache banks ([llength $banks]) or release register ([llength $release]) not found"
  }
  set path [find_timing_paths -corner $corner -path_delay max -from $banks -to $release]
  set read_slack [get_property [lindex $path 0] slack]
  report_checks -corner $corner -path_delay max -from $banks -to $release \
    -fields {fanout} -digits 1 > $reports/sta_hot_read.txt
  puts "sta: cache read path worst setup slack [format %.1f $read_slack] ps from [llength $banks] banks to [llength $release] release flops"
}
