set clock_period 2222

create_clock -name clk -period $clock_period [get_ports clk]

# port delays count from a virtual clock of the same waveform, because a neighbour's registers
# sit on the same balanced tree; layout counts these delays from the clock's arrival at the
# unit's earliest and latest register, so that port paths are not charged with the tree twice
create_clock -name clk_ports -period $clock_period

# port budgets in ps
# the interconnect registers each channel at its own edge and keeps 30% of the cycle for the wire
set interconnect_max 667
# the memory network toward the DDR controllers does the same
set memory_max 667
# the APB bridge is a register stage outside the cache, with the same wire share
set apb_max 667
# inside the design a neighbour launches or captures from its own register close by
set local_max 400
# the launching register's clock-to-output at the fast corner with a short wire
set input_min 50
# hold of the capturing register plus skew between the two clock trees, so outputs must stay 50 ps
set output_min -50

proc port_budget {name} {
  global interconnect_max memory_max apb_max local_max
  if {[string match s_* $name]} {
    return $interconnect_max
  }
  if {[string match m_* $name]} {
    return $memory_max
  }
  if {[regexp {^p(sel|enable|write|addr|wdata|strb|prot|ready|rdata|slverr)} $name]} {
    return $apb_max
  }
  return $local_max
}

# data ports
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  set_input_delay -clock clk_ports -max [port_budget $name] $port
  set_input_delay -clock clk_ports -min $input_min $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set_output_delay -clock clk_ports -max [port_budget $name] $port
  set_output_delay -clock clk_ports -min $output_min $port
}

# reset release
# rst_n is released on a clock edge (by the synchronizer in fl_top, or by the environment at its
# port), so it keeps its input delay and its paths to data pins are timed at every stage; its net
# stays unbuffered until placement, so recovery and removal at the asynchronous clear pins are
# cut until layout sets FL_RESET_TIMED to 1 from placement on
if {![info exists ::env(FL_RESET_TIMED)] || $::env(FL_RESET_TIMED) ne "1"} {
  set_false_path -to [all_registers -async_pins]
}
