# path groups, what is left in the clock group starts and ends inside
group_path -name in_to_reg -from [all_inputs]
group_path -name reg_to_out -to [all_outputs]
group_path -name in_to_out -from [all_inputs] -to [all_outputs]

# cells on the data path, counted by their output pins
proc mv_depth { pins } {
  set depth 0
  foreach pin $pins {
    if { [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr depth
    }
  }
  return $depth
}

# sta returns times in seconds
proc mv_ps { time } {
  return [expr { $time * 1e12 }]
}

proc mv_summary { group count } {
  puts "worst paths of $group: slack, logic depth, start, end"
  foreach path_end [find_timing_paths -path_delay max -path_group $group \
      -group_path_count $count -endpoint_path_count 1 -sort_by_slack] {
    # pins run from the endpoint back to the startpoint, a launching flop is
    # not counted in the depth
    set pins [[$path_end path] pins]
    set start [lindex $pins end]
    set depth [mv_depth $pins]
    if { ![get_property $start is_port] } {
      incr depth -1
    }
    puts [format "  %8.1f %4d  %s -> %s" [mv_ps [$path_end slack]] $depth \
      [get_full_name $start] [get_full_name [lindex $pins 0]]]
  }
}

foreach group {core_clock in_to_reg reg_to_out in_to_out} {
  mv_summary $group 10
}

foreach group {core_clock in_to_reg reg_to_out} {
  report_checks -path_delay max -path_group $group -fields {fanout cap slew} -digits 1
}

report_worst_slack -max -digits 1
report_tns -digits 1

# port budgets for the unit on the other side of a crossing: the latest
# arrival at each output bus, and for each input bus the output delay that
# leaves its paths exactly the time they need
if { [info exists ::env(MV_BUDGET_FILE)] } {
  set period [get_property [get_clocks core_clock] period]
  set budget [open $::env(MV_BUDGET_FILE) w]
  foreach bus $::env(MV_BUDGET_PORTS) {
    set ports [get_ports "$bus $bus\\\[*\\\]"]
    if { [llength $ports] == 0 } {
      error "no port $bus"
    }
    set pattern [format "\[get_ports {%s %s\\\[*\\\]}\]" $bus $bus]
    if { [get_property [lindex $ports 0] direction] == "output" } {
      set path_end [find_timing_paths -path_delay max -to $ports -group_path_count 1]
      set arrival [mv_ps [$path_end data_arrival_time]]
      puts $budget [format "set_input_delay %.1f -clock core_clock %s" $arrival $pattern]
    } else {
      set_input_delay 0 -clock core_clock $ports
      set path_end [find_timing_paths -path_delay max -from $ports -group_path_count 1]
      set slack [mv_ps [$path_end slack]]
      puts $budget [format "set_output_delay %.1f -clock core_clock %s" \
        [expr { $period - $slack }] $pattern]
    }
  }
  close $budget
}
