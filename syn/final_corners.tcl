# CORNER SUMMARY
# The flow's own reports give the worst slack over all corners together, so
# the routed and extracted design is reported here corner by corner.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
close [open $corner_report w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $corner_report a]
    puts $channel "== $check $corner"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only >> $corner_report
  }
}

# FAILING PATHS
# Start, end and slack of every endpoint that misses setup or hold, for the
# timing notes. A section says that no path was found when timing is met.
set failing_report $::env(REPORTS_DIR)/6_failing_paths.rpt
close [open $failing_report w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $failing_report a]
    puts $channel "== $check $corner"
    close $channel
    report_checks -path_delay $delay -corner $corner -slack_max 0 -group_path_count 200 \
      -endpoint_path_count 1 -format summary >> $failing_report
  }
}

# ROUTING
# A signal net with two or more pins and no wire is left open.
set block [ord::get_db_block]
set nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}

set channel [open $corner_report a]
puts $channel "== routing"
puts $channel "nets $nets"
puts $channel "open $open_nets"
close $channel

# AREA AND CELLS
set die [$block getDieArea]
set microns [$block getDbUnitsPerMicron]

set channel [open $corner_report a]
puts $channel "== area"
puts $channel [format "die %.2f x %.2f um" \
  [expr {double([$die dx]) / $microns}] [expr {double([$die dy]) / $microns}]]
puts $channel [format "cells %.1f um2" [expr {[rsz::design_area] * 1e12}]]
puts $channel [format "utilization %.1f %%" [expr {[rsz::utilization] * 100}]]
puts $channel "== cell usage"
close $channel
report_cell_usage >> $corner_report
