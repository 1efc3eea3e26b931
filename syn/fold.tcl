# yosys-slang elaborates every instance as its own module, so identical
# instances are folded into one module here and mapped once
proc mv_normalize { text } {
  regsub -all {\$[0-9]+} $text {$N} text
  regsub -all {autoidx [0-9]+} $text {} text
  regsub -all {module [^\n]*} $text {module} text
  return [lsort [split $text "\n"]]
}

proc mv_escape { name } {
  return [string map {[ \\[ ] \\]} $name]
}

foreach base [env_var_or_empty MV_FOLD_MODULES] {
  set modules [split [string trim [tee -q -s result.string select -list-mod "$base\$*"]] "\n"]
  if { [llength $modules] < 2 } {
    continue
  }
  set keep [lindex $modules 0]
  set reference [mv_normalize [tee -q -s result.string dump [mv_escape $keep]]]
  foreach module [lrange $modules 1 end] {
    if { [mv_normalize [tee -q -s result.string dump [mv_escape $module]]] ne $reference } {
      error "$module differs from $keep and cannot be folded"
    }
    chtype -map $module $keep
  }
  puts "folded [llength $modules] instances of $base into $keep"
}

hierarchy -top $::env(DESIGN_NAME)
