source [file join [file dirname [info script]] macro_columns.tcl]

set edge_gap 2.0
set stack_gap 2.0

set left_bank {
  {g_bank[0].u_ram.g_macro.g_row[0].g_col[0].g_256x256.u_ram}
  {g_bank[0].u_ram.g_macro.g_row[0].g_col[1].g_256x256.u_ram}
}
set right_bank {
  {g_bank[1].u_ram.g_macro.g_row[0].g_col[0].g_256x256.u_ram}
  {g_bank[1].u_ram.g_macro.g_row[0].g_col[1].g_256x256.u_ram}
}
set state_left {
  {u_rstate.g_macro.g_row[0].g_col[0].g_128x64.u_ram}
  {u_rstate.g_macro.g_row[1].g_col[0].g_128x64.u_ram}
}
set state_right {
  {u_rstate.g_macro.g_row[2].g_col[0].g_128x64.u_ram}
  {u_rstate.g_macro.g_row[3].g_col[0].g_128x64.u_ram}
}

# banks at the core edges facing in, replacement state back to back in the middle
place_centred_column $left_bank [expr {$core_left + $edge_gap}] MY $stack_gap
place_centred_column $right_bank [expr {$core_right - $edge_gap - [macro_width [lindex $right_bank 0]]}] R0 \
  $stack_gap

set state_width [macro_width [lindex $state_left 0]]
place_centred_column $state_left [expr {$core_middle_x - $stack_gap / 2.0 - $state_width}] R0 $stack_gap
place_centred_column $state_right [expr {$core_middle_x + $stack_gap / 2.0}] MY $stack_gap

check_macros
