# The port delays are budgets between this unit's registers and a neighbour's on the same tree.
# After clock tree synthesis they are counted from the clock's arrival at this unit's earliest and
# latest register, so that each corner times its ports against its own tree. The virtual clock's
# one latency took its early value from the fast corner and its late one from the slow corner,
# which charged every port path with a spread of leaves (about 80 ps) that neither corner has.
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

# earliest and latest leaf at the slow corner
# the min arrival is taken at the fast corner, so both leaves are chosen by the max arrival
set early_pin ""
set late_pin ""
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival eq "" || abs($arrival) > 1e20} {
    continue
  }
  if {$early_pin eq "" || $arrival < $earliest} {
    set early_pin $pin
    set earliest $arrival
  }
  if {$late_pin eq "" || $arrival > $latest} {
    set late_pin $pin
    set latest $arrival
  }
}
if {$early_pin eq ""} {
  error "port_latency.tcl: no clock arrival at any register"
}
puts "port delays count from [get_full_name $early_pin] ([format %.1f $earliest]) and [get_full_name $late_pin] ([format %.1f $latest])"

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

# launch at a neighbour's earliest leaf for hold and latest for setup, capture the other way round
proc reference_pin {direction limit early_pin late_pin} {
  if {($direction eq "input") == ($limit eq "-min")} {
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
    set pin [reference_pin $direction $limit $early_pin $late_pin]
    set_${direction}_delay $value -clock $tree_clock -reference_pin $pin $limit {*}$edges \
      -add_delay [get_ports $port]
  }
  incr moved
}
puts "port_latency.tcl: $moved port delays moved to $tree_clock"
