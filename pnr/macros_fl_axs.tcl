source [file join [file dirname [info script]] macro_columns.tcl]

set edge_gap 2.0
set stack_gap 2.0
set row_gap 10.0

# register files of the reorder buffer in three columns, as in its own layout
set left_column {
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[0].g_128x64.u_ram}
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[1].g_128x64.u_ram}
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[2].g_128x64.u_ram}
}
set middle_column {
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[3].g_128x64.u_ram}
  {u_rob.u_addr_ram.g_macro.g_row[0].g_col[0].g_128x64.u_ram}
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[4].g_128x64.u_ram}
}
set right_column {
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[5].g_128x64.u_ram}
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[6].g_128x64.u_ram}
  {u_rob.u_data_ram.g_macro.g_row[0].g_col[7].g_128x64.u_ram}
}

set width [macro_width [lindex $left_column 0]]
set left_pins [expr {$core_left + $edge_gap + $width}]
set right_pins [expr {$core_right - $edge_gap - $width}]

place_centred_column $left_column [expr {$core_left + $edge_gap}] MY $stack_gap
place_centred_column $middle_column [expr {($left_pins + $right_pins - $width) / 2.0}] R0 $stack_gap
place_centred_column $right_column $right_pins R0 $stack_gap

# The write data buffers drive axs_wdb_rd_data straight from their read data, with 32 ps of the
# output's 250 ps left for the wire. Each buffer therefore stands in a row along the bottom or top
# core edge, so that its ports can lie on that edge beside its pins.
proc macros_under {prefix} {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    set name [$inst getName]
    if {[[$inst getMaster] isBlock] && [string first $prefix [string map {\\ {}} $name]] == 0} {
      lappend names $name
    }
  }
  return [lsort -dictionary $names]
}

# a row at R0 ending at the right core edge, with the given gap between a pin edge and the back
# of the macro to its left, which leaves no cell rows between the macros
proc place_row {names bottom gap} {
  global core_right edge_gap
  set right [expr {$core_right - $edge_gap}]
  foreach name [lreverse $names] {
    set inst [macro_instance $name]
    set x [expr {$right - [macro_width $name]}]
    place_macro -macro_name [$inst getName] -location [list $x $bottom] -orientation R0
    align_to_track $inst
    set right [expr {[ord::dbu_to_microns [[$inst getBBox] xMin]] - $gap}]
  }
}

set bottom_row [macros_under {u_wr.g_wdb[0].}]
set top_row [macros_under {u_wr.g_wdb[1].}]
set row_height [ord::dbu_to_microns [[[macro_instance [lindex $top_row 0]] getMaster] getHeight]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top [ord::dbu_to_microns [$core yMax]]
place_row $bottom_row [expr {$core_bottom + $edge_gap}] $row_gap
place_row $top_row [expr {$core_top - $edge_gap - $row_height - 0.048}] $row_gap

check_macros
block_inner_pin_track
