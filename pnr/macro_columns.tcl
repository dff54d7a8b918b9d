set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_middle_x [expr {([ord::dbu_to_microns [$core xMin]] + [ord::dbu_to_microns [$core xMax]]) / 2.0}]
set core_middle_y [expr {([ord::dbu_to_microns [$core yMin]] + [ord::dbu_to_microns [$core yMax]]) / 2.0}]

proc macro_instance {name} {
  set inst [[ord::get_db_block] findInst $name]
  if {$inst eq "NULL" || ![[$inst getMaster] isBlock]} {
    error "macro_columns.tcl: no macro $name in the netlist"
  }
  return $inst
}

proc macro_width {name} {
  return [ord::dbu_to_microns [[[macro_instance $name] getMaster] getWidth]]
}

proc column_height {names gap} {
  set height [expr {$gap * ([llength $names] - 1)}]
  foreach name $names {
    set height [expr {$height + [ord::dbu_to_microns [[[macro_instance $name] getMaster] getHeight]]}]
  }
  return $height
}

# the macro's power pins run on M4 from 24 nm behind the inner end of its signal pins, and a via
# on an M5 track at that end touches them; the macro is shifted so that an M5 track lies 12 nm
# outside the pin edge, and the next one, 36 nm inside, is too close to the power pins to be taken
proc pin_edge_offset {inst} {
  set width [[$inst getMaster] getWidth]
  if {[$inst getOrient] in {MY R180}} {
    return [expr {$width + [ord::microns_to_dbu 0.012]}]
  }
  return [expr {-[ord::microns_to_dbu 0.012]}]
}

proc align_to_track {inst} {
  set grid [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer M5]]
  lassign [$grid getGridPatternX 0] origin count step
  set box [$inst getBBox]
  set track [expr {[$box xMin] + [pin_edge_offset $inst]}]
  set shift [expr {($origin - $track) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -exact -orientation [$inst getOrient] \
    -location [list [ord::dbu_to_microns [expr {[$box xMin] + $shift}]] [ord::dbu_to_microns [$box yMin]]]
}

# every signal pin of the fakeram and fakeregfile macros lies on M4 along one side edge, the left
# one at R0, so a column at R0 has its pins toward the left and one at MY toward the right
# stacks the macros upward from bottom; place_macro moves each one up onto the M4 track grid of
# its pins, so the next one starts from the top of the last as placed
# in a column of the given width, macros with their pins to the right keep them on its right side
proc place_column {names left bottom orientation gap {width 0.0}} {
  set y $bottom
  foreach name $names {
    set inst [macro_instance $name]
    set x $left
    if {$width > 0.0 && $orientation in {MY R180}} {
      set x [expr {$left + $width - [macro_width $name]}]
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    align_to_track $inst
    set y [expr {[ord::dbu_to_microns [[$inst getBBox] yMax]] + $gap}]
  }
}

# a column centred on the core's middle height
proc place_centred_column {names left orientation gap {width 0.0}} {
  global core_middle_y
  place_column $names $left [expr {$core_middle_y - [column_height $names $gap] / 2.0}] $orientation $gap $width
}

# every macro must be placed here, each with its pins on M4 tracks and an M5 track outside them
proc check_macros {} {
  set block [ord::get_db_block]
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M4]]
  lassign [$grid getGridPatternY 0] origin count step
  set vertical [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
  lassign [$vertical getGridPatternX 0] vertical_origin vertical_count vertical_step
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    if {[$inst getPlacementStatus] ni {LOCKED FIRM}} {
      error "macro_columns.tcl: macro [$inst getName] is not placed"
    }
    set off 0
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
        continue
      }
      set box [$iterm getBBox]
      set centre [expr {([$box yMin] + [$box yMax]) / 2}]
      if {($centre - $origin) % $step != 0} {
        incr off
      }
    }
    if {$off} {
      error "macro_columns.tcl: $off pins of [$inst getName] are off the M4 tracks"
    }
    set track [expr {[[$inst getBBox] xMin] + [pin_edge_offset $inst]}]
    if {($track - $vertical_origin) % $vertical_step != 0} {
      error "macro_columns.tcl: no M5 track outside the pins of [$inst getName]"
    }
  }
}

# an M5 blockage over the track 36 nm inside the pin edge of every macro, from 24 nm inside it,
# which keeps the M5 of a via on the track outside the edge at spacing
proc block_inner_pin_track {} {
  set block [ord::get_db_block]
  set layer [[ord::get_db_tech] findLayer M5]
  set near [ord::microns_to_dbu 0.024]
  set far [ord::microns_to_dbu 0.060]
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set box [$inst getBBox]
    if {[$inst getOrient] in {MY R180}} {
      set low [expr {[$box xMax] - $far}]
      set high [expr {[$box xMax] - $near}]
    } else {
      set low [expr {[$box xMin] + $near}]
      set high [expr {[$box xMin] + $far}]
    }
    odb::dbObstruction_create $block $layer $low [$box yMin] $high [$box yMax]
  }
}
