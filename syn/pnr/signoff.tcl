proc worst_path { scene min_max } {
  set paths [find_timing_paths -path_delay $min_max -scenes $scene -sort_by_slack \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $paths] == 0 } {
    error "no $min_max path at $scene"
  }
  return [sta::format_time [[lindex $paths 0] slack] 1]
}

proc failing_endpoints { scene min_max } {
  set paths [find_timing_paths -path_delay $min_max -scenes $scene -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  return [llength $paths]
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# timing by corner
foreach scene $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    puts $report [format "timing %s %s worst %s failing %d" $scene $check \
      [worst_path $scene $min_max] [failing_endpoints $scene $min_max]]
  }
}

# routing
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "nets $signal_nets unrouted $unrouted"

# cells other than fill, taps and macros
set physical [find_physical_only_masters]
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if { [lsearch -exact $physical [$master getName]] >= 0 } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
}
puts $report "cells $cells macros $macros"
close $report
