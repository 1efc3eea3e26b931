set clock_port [get_ports clk]
set inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set outputs [all_outputs]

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

# path classes are separated by false paths on the ports, which keeps the
# exception lists short
proc mv_select { name } {
  global inputs outputs
  unset_path_exceptions -from $inputs
  unset_path_exceptions -to $outputs
  switch $name {
    internal {
      set_false_path -from $inputs
      set_false_path -to $outputs
    }
    in_to_reg {
      set_false_path -to $outputs
      return [list -from $inputs]
    }
    reg_to_out {
      set_false_path -from $inputs
      return [list -to $outputs]
    }
    in_to_out {
      return [list -from $inputs -to $outputs]
    }
  }
  return {}
}

proc mv_summary { name count } {
  global clock_port
  set through [mv_select $name]
  puts "worst paths of $name: slack, logic depth, start, end"
  foreach path_end [find_timing_paths -path_delay max {*}$through \
      -group_path_count $count -endpoint_path_count 1 -sort_by_slack] {
    # pins run from the endpoint back to the clock port or input, a
    # launching flop or macro is not counted in the depth
    set pins [[$path_end path] pins]
    if { [get_full_name [lindex $pins end]] == [get_full_name $clock_port] } {
      set pins [lrange $pins 0 end-1]
    }
    set start [lindex $pins end]
    set depth [mv_depth $pins]
    if { ![get_property $start is_port] } {
      incr depth -1
    }
    puts [format "  %8.1f %4d  %s -> %s" [mv_ps [$path_end slack]] $depth \
      [get_full_name $start] [get_full_name [lindex $pins 0]]]
  }
  puts "worst path of $name"
  report_checks -path_delay max {*}$through -fields {fanout cap slew} -digits 1
}

set groups {internal in_to_reg reg_to_out in_to_out}

# a crossing run leaves out the internal paths
if { [info exists ::env(MV_PORT_PATHS_ONLY)] } {
  set groups [lrange $groups 1 end]
}

foreach name $groups {
  mv_summary $name 10
}
mv_select all

# failing endpoints by unit, named by the first two levels of the endpoint
puts "failing endpoints by unit: count, worst slack, unit"
set units [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 20000 \
    -endpoint_path_count 1 -slack_max 0] {
  set parts [split [get_full_name [$path_end pin]] "/."]
  set unit [join [lrange $parts 0 [expr { min(1, [llength $parts] - 2) }]] "."]
  set slack [mv_ps [$path_end slack]]
  if { [dict exists $units $unit] } {
    lassign [dict get $units $unit] count worst
    dict set units $unit [list [incr count] [expr { min($worst, $slack) }]]
  } else {
    dict set units $unit [list 1 $slack]
  }
}
dict for {unit entry} $units {
  puts [format "  %6d %8.1f  %s" {*}$entry $unit]
}

# worst endpoint of each named register group, as glob patterns on the
# endpoint pin name
if { [info exists ::env(MV_ENDPOINT_GROUPS)] } {
  puts "worst endpoint by register group: slack, logic depth, group, end"
  set data_pins [all_registers -data_pins]
  foreach {group pattern} $::env(MV_ENDPOINT_GROUPS) {
    set pins {}
    foreach pin $data_pins {
      if { [string match $pattern [get_full_name $pin]] } {
        lappend pins $pin
      }
    }
    if { [llength $pins] == 0 } {
      error "no register matches $pattern"
    }
    set path_end [find_timing_paths -path_delay max -to $pins -group_path_count 1]
    set path_pins [[$path_end path] pins]
    if { [get_full_name [lindex $path_pins end]] == [get_full_name $clock_port] } {
      set path_pins [lrange $path_pins 0 end-1]
    }
    set depth [mv_depth $path_pins]
    if { ![get_property [lindex $path_pins end] is_port] } {
      incr depth -1
    }
    puts [format "  %8.1f %4d  %s %s" [mv_ps [$path_end slack]] $depth $group \
      [get_full_name [lindex $path_pins 0]]]
  }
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
