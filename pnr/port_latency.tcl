# The port delays are budgets between this unit's registers and a neighbour's on the same tree,
# counted from the clock edge at the registers as synthesis counts them. After clock tree
# synthesis the setup delays count from the register of median clock arrival at both ends, so
# that the unit's insertion delay is counted once and alike at launch and capture; hold delays
# count from the earliest and latest register, as a neighbour may launch early and capture late.
# The virtual clock's one latency took its early value from the fast corner and its late one from
# the slow corner, which charged every port path with a spread of leaves (about 80 ps) that
# neither corner has.
set real_clocks {}
foreach clock [all_clocks] {
  if {![get_property $clock is_virtual]} {
    lappend real_clocks [get_name $clock]
  }
}
if {[llength $real_clocks] != 1} {
  error "port_latency.tcl: expected one clock with a tree, found [llength $real_clocks]"
}
set tree_clock [lindex $real_clocks 0]

# earliest, median and latest leaf at the slow corner
# the min arrival is taken at the fast corner, so all three are chosen by the max arrival
set leaves {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival eq "" || abs($arrival) > 1e20} {
    continue
  }
  lappend leaves [list $arrival $pin]
}
if {[llength $leaves] == 0} {
  error "port_latency.tcl: no clock arrival at any register"
}
set leaves [lsort -real -index 0 $leaves]
lassign [lindex $leaves 0] earliest early_pin
lassign [lindex $leaves [expr {[llength $leaves] / 2}]] median median_pin
lassign [lindex $leaves end] latest late_pin
puts "port delays count from [get_full_name $early_pin] ([format %.1f $earliest]),\
  [get_full_name $median_pin] ([format %.1f $median]) and [get_full_name $late_pin] ([format %.1f $latest])"

# port delays as written, on a virtual clock or on leaves chosen before
set written [file join $::env(OBJECTS_DIR) port_delays_before.sdc]
write_sdc -no_timestamp $written
set stream [open $written r]
set delays {}
foreach line [split [read $stream] \n] {
  if {[regexp {^set_(input|output)_delay .*-clock \[get_clocks \{([^\}]+)\}\]} $line -> direction clock]
      && ([get_property [get_clocks $clock] is_virtual] || [string match "* -reference_pin *" $line])} {
    lappend delays $line
  }
}
close $stream
if {[llength $delays] == 0} {
  error "port_latency.tcl: no port delay on a virtual clock or a leaf"
}

# setup from the median leaf at both ends; hold launches at a neighbour's earliest leaf and
# captures at its latest
proc reference_pin {direction limit early_pin median_pin late_pin} {
  if {$limit eq "-max"} {
    return $median_pin
  }
  if {$direction eq "input"} {
    return $early_pin
  }
  return $late_pin
}

set moved 0
foreach line $delays {
  regexp {^set_(input|output)_delay } $line -> direction
  regexp {\-clock \[get_clocks \{([^\}]+)\}\]} $line -> clock
  regexp {\[get_ports \{(.+)\}\]$} $line -> port
  regexp {^set_\w+ (\S+) } $line -> value
  set limits {}
  set edges {}
  foreach option {-min -max} {
    if {[regexp " ${option}( |\$)" $line]} {
      lappend limits $option
    }
  }
  foreach option {-rise -fall} {
    if {[regexp " ${option}( |\$)" $line]} {
      lappend edges $option
    }
  }
  if {[llength $limits] == 0} {
    set limits {-min -max}
  }
  unset_${direction}_delay -clock $clock {*}$limits {*}$edges [get_ports $port]
  foreach limit $limits {
    set pin [reference_pin $direction $limit $early_pin $median_pin $late_pin]
    set_${direction}_delay $value -clock $tree_clock -reference_pin $pin $limit {*}$edges \
      -add_delay [get_ports $port]
  }
  incr moved
}
puts "port_latency.tcl: $moved port delays moved to $tree_clock"
