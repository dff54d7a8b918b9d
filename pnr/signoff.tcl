set signoff [open [file join $::env(REPORTS_DIR) 6_signoff.rpt] w]
set block [ord::get_db_block]

# cells
set physical [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact $physical [$master getName]] < 0} {
    incr cells
  }
}
puts $signoff "\[cells\]"
puts $signoff "cells $cells"
puts $signoff "macros $macros"

# area
puts $signoff "\[area\]"
puts $signoff "area_um2 [sta::format_area [rsz::design_area] 1]"
puts $signoff "utilization_percent [format %.1f [expr {[rsz::utilization] * 100}]]"

# worst slack by corner, in ps
foreach corner $::env(CORNERS) {
  puts $signoff "\[timing $corner\]"
  puts $signoff "setup_ps [format %.1f [worst_slack -corner $corner -max]]"
  puts $signoff "hold_ps [format %.1f [worst_slack -corner $corner -min]]"
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "\[routing\]"
puts $signoff "unrouted_nets $unrouted"

close $signoff
