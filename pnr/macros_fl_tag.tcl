# The placer set register files with their pins a halo away from the back of another macro, where
# the router could not bring every pin out. The tag banks go to the left and right edges with
# their pins toward the core, and the register files in a row along the bottom with wide gaps.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
set margin 4.0

set banks {}
set files {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match fakeram* [$master getName]]} {
    lappend banks $inst
  } else {
    lappend files $inst
  }
}

# banks: half on each side, stacked from the top
set half [expr {([llength $banks] + 1) / 2}]
set index 0
foreach inst $banks {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set row [expr {$index % $half}]
  set y [expr {$core_top - $margin - ($row + 1) * ($height + $margin)}]
  if {$index < $half} {
    place_macro -macro_name [$inst getName] -location [list [expr {$core_left + $margin}] $y] -orientation MY
  } else {
    place_macro -macro_name [$inst getName] -location [list [expr {$core_right - $margin - $width}] $y] \
      -orientation R0
  }
  incr index
}

# register files: evenly between the bank columns, pins to the left
set count [llength $files]
if {$count > 0} {
  set bank_width 0.0
  if {[llength $banks] > 0} {
    set bank_width [expr {double([[[lindex $banks 0] getMaster] getWidth]) / $dbu}]
  }
  set left [expr {$core_left + 2 * $margin + $bank_width}]
  set right [expr {$core_right - 2 * $margin - $bank_width}]
  set pitch [expr {($right - $left) / $count}]
  set index 0
  foreach inst $files {
    set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
    set x [expr {$left + ($index + 1) * $pitch - $width}]
    place_macro -macro_name [$inst getName] -location [list $x [expr {$core_bottom + $margin}]] -orientation R0
    incr index
  }
}
