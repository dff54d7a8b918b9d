# The port delays are budgets between this unit's registers and a neighbour's on the same tree,
# so once the tree is built every virtual clock takes its mean insertion delay as source latency.
set virtual_clocks {}
foreach clock [all_clocks] {
  if {[get_property $clock is_virtual]} {
    lappend virtual_clocks $clock
  }
}

if {[llength $virtual_clocks] > 0} {
  set total 0.0
  set count 0
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival ne "" && abs($arrival) < 1e20} {
      set total [expr {$total + $arrival}]
      incr count
    }
  }
  if {$count == 0} {
    error "port_latency.tcl: no clock arrival at any register"
  }
  set latency [expr {$total / $count}]
  puts "port clocks take the mean insertion delay [format %.1f $latency] of $count clock pins"
  set_clock_latency -source $latency $virtual_clocks
}
