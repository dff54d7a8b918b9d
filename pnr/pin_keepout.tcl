set block [ord::get_db_block]
set die [$block getDieArea]
set reach [ord::microns_to_dbu 12.0]
set margin [ord::microns_to_dbu 2.0]
set stretches [dict create left {} right {} bottom {} top {}]

# a macro near the die edge takes the M1 to M4 tracks behind it, so no port is placed on the
# stretch of edge beside it
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set across [list [expr {[$box yMin] - $margin}] [expr {[$box yMax] + $margin}]]
  set along [list [expr {[$box xMin] - $margin}] [expr {[$box xMax] + $margin}]]
  if {[$box xMin] - [$die xMin] < $reach} {
    dict lappend stretches left $across
  }
  if {[$die xMax] - [$box xMax] < $reach} {
    dict lappend stretches right $across
  }
  if {[$box yMin] - [$die yMin] < $reach} {
    dict lappend stretches bottom $along
  }
  if {[$die yMax] - [$box yMax] < $reach} {
    dict lappend stretches top $along
  }
}

# overlapping stretches of one edge are merged
set excludes {}
dict for {edge spans} $stretches {
  set merged {}
  foreach span [lsort -integer -index 0 $spans] {
    lassign $span low high
    if {[llength $merged] && $low <= [lindex $merged end 1]} {
      lset merged end 1 [expr {max($high, [lindex $merged end 1])}]
    } else {
      lappend merged $span
    }
  }
  foreach span $merged {
    lassign $span low high
    lappend excludes -exclude $edge:[ord::dbu_to_microns $low]-[ord::dbu_to_microns $high]
  }
}
if {[llength $excludes]} {
  puts "pin_keepout.tcl: [join $excludes]"
  set arguments [expr {[info exists ::env(PLACE_PINS_ARGS)] ? $::env(PLACE_PINS_ARGS) : ""}]
  set ::env(PLACE_PINS_ARGS) [concat $arguments $excludes]
}
