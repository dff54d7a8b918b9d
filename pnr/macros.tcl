source [file join [file dirname [info script]] macro_columns.tcl]

set edge_gap 2.0
set stack_gap 2.0

set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]

# columns of even height, in the order of the names

# fewest columns that fit the core height, each filled up to an even share of the total
proc split_columns {names count share} {
  global stack_gap
  set columns {}
  set column {}
  set height 0.0
  foreach name $names {
    set macro_height [expr {[ord::dbu_to_microns [[[macro_instance $name] getMaster] getHeight]] + $stack_gap}]
    if {[llength $column] && $height + $macro_height > $share + 0.001 && [llength $columns] < $count - 1} {
      lappend columns $column
      set column {}
      set height 0.0
    }
    lappend column $name
    set height [expr {$height + $macro_height}]
  }
  lappend columns $column
  return $columns
}

set core_height [expr {[ord::dbu_to_microns [$core yMax]] - [ord::dbu_to_microns [$core yMin]]}]
set room [expr {$core_height - 2 * $edge_gap}]
set total [expr {[column_height $names $stack_gap] + $stack_gap}]
set count [expr {int(ceil($total / $room))}]
while {1} {
  set columns [split_columns $names $count [expr {$total / $count}]]
  set fits 1
  foreach column $columns {
    if {[column_height $column $stack_gap] > $room} {
      set fits 0
    }
  }
  if {$fits} {
    break
  }
  if {$count >= [llength $names]} {
    error "macros.tcl: the macros do not fit the core height"
  }
  incr count
}

# columns and channels across the core width
set widths {}
foreach column $columns {
  set widest 0.0
  foreach name $column {
    set widest [expr {max($widest, [macro_width $name])}]
  }
  lappend widths $widest
}
set used [expr {2 * $edge_gap}]
foreach width $widths {
  set used [expr {$used + $width}]
}
set count [llength $columns]
set channel [expr {$count > 1 ? ($core_right - $core_left - $used) / ($count - 1) : 0.0}]
if {$count > 1 && $channel < 4 * $::env(MACRO_ROWS_HALO_X)} {
  error "macros.tcl: channels of [format %.1f $channel] um between $count columns leave no room for cells"
}

# the first column faces right from the left core edge, the others face left
set left [expr {$core_left + $edge_gap}]
set index 0
foreach column $columns width $widths {
  set orientation [expr {$index == 0 ? "MY" : "R0"}]
  place_centred_column $column $left $orientation $stack_gap $width
  set left [expr {$left + $width + $channel}]
  incr index
}
puts "macros.tcl: [llength $names] macros in $count columns, channels of [format %.1f $channel] um"

check_macros
