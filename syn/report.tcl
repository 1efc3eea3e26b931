# launch and capture points, macros included
set clock_port [get_ports clk]
set macro_clocks [get_pins -hierarchical -quiet {*/clk */rclk */wclk}]
set macro_inputs [get_pins -hierarchical -quiet {*/ce_in */we_in */addr_in* */wd_in* \
  */wen_in */waddr_in* */wdata_in* */wmask_in* */ren_in */raddr_in*}]
set launch [concat [all_registers -clock_pins] $macro_clocks]
set capture [concat [all_registers -data_pins] $macro_inputs]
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

proc mv_summary { name from to count } {
  global clock_port
  puts "worst paths of $name: slack, logic depth, start, end"
  foreach path_end [find_timing_paths -path_delay max -from $from -to $to \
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
}

set groups [list \
  internal $launch $capture \
  in_to_reg $inputs $capture \
  reg_to_out $launch $outputs \
  in_to_out $inputs $outputs]

# a crossing run leaves out the internal paths, which take longest
if { [info exists ::env(MV_PORT_PATHS_ONLY)] } {
  set groups [lrange $groups 3 end]
}

foreach {name from to} $groups {
  mv_summary $name $from $to 10
}

foreach {name from to} $groups {
  puts "worst path of $name"
  report_checks -path_delay max -from $from -to $to -fields {fanout cap slew} -digits 1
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
