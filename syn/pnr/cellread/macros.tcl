# beat banks in two columns, pin edges facing a shared channel
set column_x {6.48 72.144}
set column_orient {MY R0}
set row_y {6.48 58.32 110.16 162.0}

for {set bank 0} {$bank < 8} {incr bank} {
  set column [expr {$bank % 2}]
  set row [expr {$bank / 2}]
  set name "u_cell_buffer.g_bank\\\[$bank\\\].u_ram.g_fakeram.g_column\\\[0\\\].u_macro"
  place_macro -macro_name $name \
    -location [list [lindex $column_x $column] [lindex $row_y $row]] \
    -orientation [lindex $column_orient $column]
}
