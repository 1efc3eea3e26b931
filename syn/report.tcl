set clock_port [get_ports clk]
set inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set outputs [all_outputs]
set reg_data_pins [all_registers -data_pins]
set start_time [clock seconds]

# Paths launched at an input get their own path group and every other path
# stays in the clock group, so one timing update serves all four classes. A
# class is then a group and an endpoint set, which needs no filtered search.
group_path -name from_inputs -from $inputs

proc mv_class { name } {
  global outputs reg_data_pins
  switch $name {
    internal { return [list -path_group core_clock -to $reg_data_pins] }
    in_to_reg { return [list -path_group from_inputs -to $reg_data_pins] }
    reg_to_out { return [list -path_group core_clock -to $outputs] }
    in_to_out { return [list -path_group from_inputs -to $outputs] }
  }
  error "no path class $name"
}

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

# pins from the endpoint back to the start point, without the clock port
proc mv_path_pins { path_end } {
  global clock_port
  set pins [[$path_end path] pins]
  if { [get_full_name [lindex $pins end]] == [get_full_name $clock_port] } {
    set pins [lrange $pins 0 end-1]
  }
  return $pins
}

# a launching flop or macro is not counted in the depth
proc mv_path_depth { pins } {
  set depth [mv_depth $pins]
  if { ![get_property [lindex $pins end] is_port] } {
    incr depth -1
  }
  return $depth
}

# a query without -path_group returns the worst end of each group
proc mv_worst { path_ends } {
  set worst {}
  foreach path_end $path_ends {
    if { $worst == {} || [$path_end slack] < [$worst slack] } {
      set worst $path_end
    }
  }
  return $worst
}

proc mv_summary { name count } {
  set class [mv_class $name]
  puts "worst paths of $name: slack, logic depth, start, end"
  set path_ends [find_timing_paths -path_delay max {*}$class \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    puts "  no constrained path"
    return
  }
  foreach path_end $path_ends {
    set pins [mv_path_pins $path_end]
    puts [format "  %8.1f %4d  %s -> %s" [mv_ps [$path_end slack]] [mv_path_depth $pins] \
      [get_full_name [lindex $pins end]] [get_full_name [lindex $pins 0]]]
  }
  puts "worst path of $name"
  report_checks -path_delay max {*}$class -fields {fanout cap slew} -digits 1
}

set classes {internal in_to_reg reg_to_out in_to_out}

# a crossing run leaves out the internal paths
if { [info exists ::env(MV_PORT_PATHS_ONLY)] } {
  set classes [lrange $classes 1 end]
}

foreach name $classes {
  mv_summary $name 10
}

# worst path through each port bus, named without the bit index
proc mv_buses { ports } {
  set buses [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
    dict lappend buses $bus $port
  }
  return $buses
}

puts "worst path to each output bus: slack, logic depth, bus, start"
dict for {bus ports} [mv_buses $outputs] {
  set path_end [mv_worst [find_timing_paths -path_delay max -to $ports -group_path_count 1]]
  if { $path_end == {} } {
    puts [format "  %8s %4s  %s" none - $bus]
    continue
  }
  set pins [mv_path_pins $path_end]
  puts [format "  %8.1f %4d  %s %s" [mv_ps [$path_end slack]] [mv_path_depth $pins] $bus \
    [get_full_name [lindex $pins end]]]
}

# A port without a load reads as minus its input delay, so a port slack below
# the worst endpoint slack cannot belong to a path and is left out.
set worst_endpoint [mv_ps [sta::worst_slack_cmd max]]
puts "worst slack through each input bus: slack, bus"
dict for {bus ports} [mv_buses $inputs] {
  set slack {}
  foreach port $ports {
    set port_slack [get_property $port slack_max]
    if { $port_slack < $worst_endpoint - 0.05 } {
      continue
    }
    if { $slack == {} || $port_slack < $slack } {
      set slack $port_slack
    }
  }
  if { $slack == {} || abs($slack) > 1e20 } {
    puts [format "  %8s  %s" none $bus]
  } else {
    puts [format "  %8.1f  %s" $slack $bus]
  }
}

# failing endpoints by unit, named by the first two levels of the endpoint
puts "failing endpoints by unit: count, worst slack, unit"
set failing_limit 20000
set failing [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count $failing_limit \
    -endpoint_path_count 1 -slack_max 0] {
  set pin [get_full_name [$path_end pin]]
  set slack [mv_ps [$path_end slack]]
  if { ![dict exists $failing $pin] || $slack < [dict get $failing $pin] } {
    dict set failing $pin $slack
  }
}
set units [dict create]
dict for {pin slack} $failing {
  set parts [split $pin "/."]
  set unit [join [lrange $parts 0 [expr { min(1, [llength $parts] - 2) }]] "."]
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
if { [dict size $failing] >= $failing_limit } {
  puts "  listing stopped at $failing_limit endpoints of a group"
}

# worst endpoint of each named register group, as glob patterns on the
# endpoint pin name
if { [info exists ::env(MV_ENDPOINT_GROUPS)] } {
  puts "worst endpoint by register group: slack, logic depth, group, end"
  set data_names [lmap pin $reg_data_pins { get_full_name $pin }]
  foreach {group pattern} $::env(MV_ENDPOINT_GROUPS) {
    set pins [lmap index [lsearch -all -glob $data_names $pattern] {
      lindex $reg_data_pins $index
    }]
    if { [llength $pins] == 0 } {
      error "no register matches $pattern"
    }
    set path_end [mv_worst [find_timing_paths -path_delay max -to $pins -group_path_count 1]]
    set path_pins [mv_path_pins $path_end]
    puts [format "  %8.1f %4d  %s %s" [mv_ps [$path_end slack]] [mv_path_depth $path_pins] \
      $group [get_full_name [lindex $path_pins 0]]]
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
  set needed {}
  foreach bus $::env(MV_BUDGET_PORTS) {
    set ports [get_ports "$bus $bus\\\[*\\\]"]
    if { [llength $ports] == 0 } {
      error "no port $bus"
    }
    set pattern [format "\[get_ports {%s %s\\\[*\\\]}\]" $bus $bus]
    if { [get_property [lindex $ports 0] direction] == "output" } {
      set path_end [mv_worst [find_timing_paths -path_delay max -to $ports -group_path_count 1]]
      set arrival [mv_ps [$path_end data_arrival_time]]
      puts $budget [format "set_input_delay %.1f -clock core_clock %s" $arrival $pattern]
    } else {
      lappend needed $bus $ports $pattern
    }
  }

  # The time that an input port leaves for the other side is its slack with a
  # zero input delay, which is its slack plus its arrival. Taking it that way
  # avoids a second timing update of the whole cone.
  foreach {bus ports pattern} $needed {
    set slack {}
    foreach port $ports {
      set pin [sta::get_port_pin $port]
      foreach edge {rise fall} {
        set port_slack [get_property $port slack_max_$edge]
        if { abs($port_slack) > 1e20 } {
          continue
        }
        set port_slack [expr { $port_slack + [get_property $pin arrival_max_$edge] }]
        if { $slack == {} || $port_slack < $slack } {
          set slack $port_slack
        }
      }
    }
    if { $slack == {} } {
      error "no constrained path from $bus"
    }
    puts $budget [format "set_output_delay %.1f -clock core_clock %s" \
      [expr { $period - $slack }] $pattern]
  }
  close $budget
}

puts "report run time: [expr { [clock seconds] - $start_time }] s"
