source [file join [file dirname [info script]] macro_columns.tcl]

set edge_gap 2.0
set stack_gap 2.0

set left_column {
  {u_data_ram.g_macro.g_row[0].g_col[0].g_128x64.u_ram}
  {u_data_ram.g_macro.g_row[0].g_col[1].g_128x64.u_ram}
  {u_data_ram.g_macro.g_row[0].g_col[2].g_128x64.u_ram}
}
set middle_column {
  {u_data_ram.g_macro.g_row[0].g_col[3].g_128x64.u_ram}
  {u_addr_ram.g_macro.g_row[0].g_col[0].g_128x64.u_ram}
  {u_data_ram.g_macro.g_row[0].g_col[4].g_128x64.u_ram}
}
set right_column {
  {u_data_ram.g_macro.g_row[0].g_col[5].g_128x64.u_ram}
  {u_data_ram.g_macro.g_row[0].g_col[6].g_128x64.u_ram}
  {u_data_ram.g_macro.g_row[0].g_col[7].g_128x64.u_ram}
}

set width [macro_width [lindex $left_column 0]]
set left_pins [expr {$core_left + $edge_gap + $width}]
set right_pins [expr {$core_right - $edge_gap - $width}]

# the left column faces right, the others face left, with channels of equal width
place_centred_column $left_column [expr {$core_left + $edge_gap}] MY $stack_gap
place_centred_column $middle_column [expr {($left_pins + $right_pins - $width) / 2.0}] R0 $stack_gap
place_centred_column $right_column $right_pins R0 $stack_gap

check_macros

# A via on the M5 track 36 nm inside a pin edge puts its M4 onto the power pins of the macro. The
# router took that track at pins of the right column that sit beside the M6 power stripes, and left
# five shorts, so the track is blocked over every macro.
block_inner_pin_track
