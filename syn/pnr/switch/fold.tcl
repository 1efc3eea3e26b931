# The switch repeats its tiles, egress units and slices. Every set of modules
# of one name that yosys-slang elaborated alike is folded into one module,
# the leaves first, so each distinct module is mapped once. Modules that
# differ (an egress unit keeps its own index) stay apart.
source [file join [file dirname [info script]] .. .. fold.tcl]

set total 0
set folded 1
while { $folded > 0 } {
  set folded 0
  set groups [dict create]
  foreach module [split [string trim [tee -q -s result.string select -list-mod "*\$*"]] "\n"] {
    dict lappend groups [lindex [split $module "\$"] 0] $module
  }

  dict for {base modules} $groups {
    if { [llength $modules] < 2 } {
      continue
    }
    set kept [dict create]
    foreach module $modules {
      set text [join [mv_normalize [tee -q -s result.string dump [mv_escape $module]]] "\n"]
      if { [dict exists $kept $text] } {
        chtype -map $module [dict get $kept $text]
        incr folded
      } else {
        dict set kept $text $module
      }
    }
  }

  hierarchy -top $::env(DESIGN_NAME)
  incr total $folded
}
puts "folded $total modules into identical ones"

# Each egress unit drives the whole of the shared statistics, credit and
# flush bundles, with x on the rows of the other outputs, so four kept egress
# modules would drive the same nets, and flattened ones would lose their own
# drivers to the x. The x drivers become open wires, and the egress units are
# flattened into the switch while every other module stays.
set scratch [file join $::env(OBJECTS_DIR) mv_egress_open.rtlil]
foreach module [split [string trim [tee -q -s result.string select -list-mod "mv_egress\$*"]] "\n"] {
  opt_clean [mv_escape $module]
  set opened 0
  set wires {}
  set lines {}
  foreach line [split [tee -q -s result.string dump [mv_escape $module]] "\n"] {
    if { [string match "  connect *" $line] } {
      while { [regexp {^(.*[ \{])([0-9]+)'x+([ \}].*|)$} $line -> head width tail] } {
        lappend wires "  wire width $width \\mv_open_$opened"
        set line "$head\\mv_open_$opened$tail"
        incr opened
      }
    }
    lappend lines $line
    if { [string match "module *" $line] } {
      lappend lines "@WIRES@"
    }
  }
  set file [open $scratch w]
  puts $file [string map [list "@WIRES@" [join $wires "\n"]] [join $lines "\n"]]
  close $file
  read_rtlil -overwrite $scratch
  puts "opened $opened x drivers in $module"
}

set kept_modules {}
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  if { ![string match "mv_egress\$*" $module] } {
    lappend kept_modules $module
    setattr -mod -set keep_hierarchy 1 [mv_escape $module]
  }
}
flatten
foreach module $kept_modules {
  setattr -mod -unset keep_hierarchy [mv_escape $module]
}
