# SETTINGS
set settings [dict create {*}$argv]
foreach key {top filelist libs sdc out} {
  if {![dict exists $settings $key]} {
    puts stderr "synth.tcl: setting '$key' is missing"
    exit 2
  }
}

proc setting {key {default {}}} {
  global settings
  if {[dict exists $settings $key]} {
    return [dict get $settings $key]
  }
  return $default
}

set top [setting top]
set out [setting out]
file mkdir $out

# File lists hold one source a line, relative to the list. Options are
# refused rather than passed over, so a list that needs them fails loudly.
proc list_sources {path} {
  set folder [file dirname $path]
  set channel [open $path r]
  set sources [list]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[string match {[-+]*} $line]} {
      close $channel
      puts stderr "synth.tcl: $path: option '$line' is not supported in a synthesis file list"
      exit 2
    }
    lappend sources [file join $folder $line]
  }
  close $channel
  return $sources
}

# LIBRARIES
foreach lib [setting libs] {
  read_liberty $lib
}
if {[setting dont_use] ne ""} {
  set_dont_use [setting dont_use]
}
foreach lef [setting lefs] {
  read_lef $lef
}
if {[setting rc] ne ""} {
  flow_source [setting rc]
}

# DESIGN
set_thread_count [setting threads 1]
set_design_rules -same_polarity
# Units named in 'keep' stay modules with the ports of their text, built in
# place with the times of the whole design, so that each can be proved alone.
if {[setting keep] ne ""} {
  set_keep_hierarchy -in_place [setting keep]
}
read_rtl -top $top [list_sources [setting filelist]]
link_design $top

# CONSTRAINTS
# The SDC cuts recovery checks on the unbuffered reset net while this is set.
set pre_placement 1
read_sdc [setting sdc]
if {[setting stages] ne ""} {
  synthesize -stages [setting stages]
} else {
  synthesize
}

# REPORTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/area.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types > $out/check_types.rpt
report_worst_slack > $out/timing.rpt
report_tns >> $out/timing.rpt
report_checks -path_count 20 >> $out/timing.rpt
report_checks -path_count 500 -format end > $out/endpoints.rpt

# SLACK CHECK
# The netlist has no buffers yet on wide nets, which layout adds, so its own
# timing is far too slow there. The check goes by the estimate of the layout,
# the figure of FLOW-040.
proc estimate_paths {path} {
  set channel [open $path r]
  set paths [list]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Path from (\S+) to (\S+):.* slack (-?[0-9.eE+-]+)$} $line -> start end slack]} {
      lappend paths [list $slack $start $end]
    }
  }
  close $channel
  return [lsort -real -index 0 $paths]
}

report_results
set paths [estimate_paths $out/estimate.rpt]
if {[llength $paths] == 0} {
  puts "synth: FAILED, the estimate holds no timed path"
  exit 1
}
set slack [lindex $paths 0 0]
foreach path $paths {
  puts [format "synth: estimate slack %9.1f ps  %s -> %s" {*}$path]
}
if {$slack < 0 && [setting slack_check on] eq "on"} {
  puts "synth: FAILED, worst setup slack $slack ps by the estimate"
  puts "synth: netlist paths before repair in $out/timing.rpt and $out/endpoints.rpt"
  exit 1
}
puts "synth: done, worst setup slack $slack ps by the estimate"
