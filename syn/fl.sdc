set clock_period 2222

create_clock -name clk -period $clock_period [get_ports clk]

# port delays count from a virtual clock of the same waveform, so that both ends of a crossing
# count from the clock edge at their own registers; the units sit on one balanced tree, and a
# delay on the real clock would charge the sender with its insertion delay and credit the
# receiver with it
create_clock -name clk_ports -period $clock_period

# unit boundaries in ps
# a registered output is valid at boundary_valid after the edge at the sender's registers, and
# reaches the receiver boundary_wire later
set boundary_valid 250
set boundary_wire 300
set boundary_arrival [expr {$boundary_valid + $boundary_wire}]

# the interconnect, the memory network and the APB bridge register each channel at their own
# edge and keep 30% of the cycle for the wire
set interconnect_max 667
set memory_max 667
set apb_max 667

# hold: the launching register's clock-to-output at the fast corner with a short wire, and the
# capturing register's hold plus skew between the two trees
set input_min 50
set output_min -50

# exception pairs: sender unit and port, receiver unit and port, the time at which the sender's
# output is valid and the time at which the receiver's input arrives, both counted from the edge
# at the unit's own registers; the receiver's share is the period less its arrival, and the wire
# gets at least boundary_wire in between
# the stage-5 status and fires follow the owners' registered answers through the commit decision
# of fl_tag, which the owners use at the end of the same cycle to pick among their prepared answers
# fl_top stands for the APB decode on the far side of the slice's register ports; fl_apb drives
# top_reg_* from the APB inputs (667 ps) in the cycle, so they arrive late, and the read data
# must leave flops in fl_csr
set boundary_exceptions {
  {fl_tag.tag_s5_commit fl_msh.tag_s5_commit 1000 1300}
  {fl_tag.tag_s5_commit fl_wbb.tag_s5_commit 1000 1300}
  {fl_tag.tag_s5_leave fl_msh.tag_s5_leave 1000 1300}
  {fl_tag.tag_s5_leave fl_wbb.tag_s5_leave 1000 1300}
  {fl_tag.tag_s5_hold fl_msh.tag_s5_hold 1000 1300}
  {fl_tag.tag_s5_hold fl_wbb.tag_s5_hold 1000 1300}
  {fl_tag.tag_mcmd_fire fl_msh.tag_mcmd_fire 1000 1300}
  {fl_tag.tag_bcmd_fire fl_wbb.tag_bcmd_fire 1000 1300}
  {fl_tag.tag_dop_fire fl_dat.tag_dop_fire 1000 1300}
  {fl_top.top_reg_wr fl_csr.top_reg_wr 767 1067}
  {fl_top.top_reg_rd fl_csr.top_reg_rd 767 1067}
  {fl_top.top_reg_addr fl_csr.top_reg_addr 767 1067}
  {fl_top.top_reg_wdata fl_csr.top_reg_wdata 767 1067}
  {fl_top.top_reg_strb fl_csr.top_reg_strb 767 1067}
}

# blocks laid out in place of their unit take the unit's rows on ports of the same name, and
# these times on ports that their unit joins to its own logic: the reorder buffer's times lie
# between the arrival and required times at its pins in fl_axs synthesized with the block kept
# apart; in fl_dat the fill head, the fill taken in and the stage-4 read reach the banks through
# a bank decode (about 100 ps), the read's row, the row of the fill taken in and the turn come
# straight from a port or a flop, the other bank's want adds an OR to the decode, and the return
# room adds a credit sum to the banks' registered flight flags; the results pass a bank mux and
# the queue bypass into the return and victim registers (about 520 ps with setup)
set inner_blocks {fl_axs_rob fl_axs fl_dat_bank fl_dat}
set inner_ports {
  {fl_axs_rob output rob_free_valid 350}
  {fl_axs_rob output retry_valid 400}
  {fl_axs_rob output retry_addr 700}
  {fl_axs_rob output retry_part 700}
  {fl_axs_rob output retry_pipe 700}
  {fl_axs_rob output rob_quota_part 1200}
  {fl_axs_rob output rob_mshr_part 1200}
  {fl_axs_rob output rob_full_kept 1700}
  {fl_axs_rob output rob_full_grown 1750}
  {fl_axs_rob input alloc_fire 1400}
  {fl_axs_rob input alloc_id 1350}
  {fl_axs_rob input alloc_beats 1700}
  {fl_axs_rob input alloc_last 1500}
  {fl_axs_rob input alloc_resp 1550}
  {fl_axs_rob input alloc_addr 1600}
  {fl_axs_rob input alloc_part 1500}
  {fl_axs_rob input alloc_pipe 1500}
  {fl_axs_rob input alloc_held 1500}
  {fl_axs_rob input retry_fire 1300}
  {fl_axs_rob input quota_wait 300}
  {fl_axs_rob input quota_wait_next 1300}
  {fl_axs_rob input read_limit 1250}
  {fl_dat_bank output fill_ready 1350}
  {fl_dat_bank input fill_valid 650}
  {fl_dat_bank input fill_row 650}
  {fl_dat_bank input fill_data 650}
  {fl_dat_bank input fill_poison 650}
  {fl_dat_bank input fill_arrive 650}
  {fl_dat_bank input fill_arrive_row 600}
  {fl_dat_bank input drd_arrive 650}
  {fl_dat_bank input drd_row 600}
  {fl_dat_bank input turn 550}
  {fl_dat_bank input peer_drd_want 700}
  {fl_dat_bank input ret_room 700}
  {fl_dat_bank output ret_valid 1700}
  {fl_dat_bank output ret_rob 1700}
  {fl_dat_bank output ret_data 1700}
  {fl_dat_bank output ret_resp 1700}
  {fl_dat_bank output vic_valid 1700}
  {fl_dat_bank output vic_wbb 1700}
  {fl_dat_bank output vic_data 1700}
  {fl_dat_bank output vic_poison 1700}
}

proc design_name {} {
  set design [current_design]
  if {[catch {get_name $design} name]} {
    set name $design
  }
  return $name
}

# exception times of the design's own ports, the tightest where a port has several pairs
# fl_top's side of its rows is the slice's box pins, which the top's run does not time
proc exception_times {design} {
  global boundary_exceptions boundary_wire clock_period inner_blocks inner_ports
  if {$design eq "fl_top"} {
    return [dict create]
  }
  set unit $design
  if {[dict exists $inner_blocks $design]} {
    set unit [dict get $inner_blocks $design]
  }
  set times [dict create]
  foreach pair $boundary_exceptions {
    lassign $pair sender receiver valid arrival
    if {$arrival - $valid < $boundary_wire || $arrival > $clock_period} {
      error "fl.sdc: the split of $sender -> $receiver leaves the wire less than $boundary_wire ps"
    }
    lassign [split $sender .] sender_unit sender_port
    lassign [split $receiver .] receiver_unit receiver_port
    set slice_side [expr {$design eq "fl_slice"}]
    if {$sender_unit eq $unit || ($slice_side && $receiver_unit eq "fl_top")} {
      set key output,$sender_port
      if {![dict exists $times $key] || [dict get $times $key] > $valid} {
        dict set times $key $valid
      }
    }
    if {$receiver_unit eq $unit || ($slice_side && $sender_unit eq "fl_top")} {
      set key input,$receiver_port
      if {![dict exists $times $key] || [dict get $times $key] < $arrival} {
        dict set times $key $arrival
      }
    }
  }
  foreach row $inner_ports {
    lassign $row block direction port time
    if {$block eq $design} {
      dict set times $direction,$port $time
    }
  }
  return $times
}

# bus bits take the budget of their bus
proc bus_name {name} {
  regsub {\[[0-9]+\]$} $name "" name
  return $name
}

proc input_budget {design times name} {
  global interconnect_max memory_max apb_max boundary_arrival
  if {$design eq "fl_top"} {
    if {[regexp {^(s_|m_)} $name]} {
      return $interconnect_max
    }
    return $apb_max
  }
  if {[dict exists $times input,[bus_name $name]]} {
    return [dict get $times input,[bus_name $name]]
  }
  if {[string match s_* $name]} {
    return $interconnect_max
  }
  if {[string match m_* $name]} {
    return $memory_max
  }
  return $boundary_arrival
}

proc output_valid {design times name} {
  global interconnect_max memory_max apb_max boundary_valid clock_period
  if {$design eq "fl_top"} {
    if {[regexp {^(s_|m_)} $name]} {
      return [expr {$clock_period - $interconnect_max}]
    }
    return [expr {$clock_period - $apb_max}]
  }
  if {[dict exists $times output,[bus_name $name]]} {
    return [dict get $times output,[bus_name $name]]
  }
  if {[string match s_* $name]} {
    return [expr {$clock_period - $interconnect_max}]
  }
  if {[string match m_* $name]} {
    return [expr {$clock_period - $memory_max}]
  }
  return $boundary_valid
}

set design [design_name]
set times [exception_times $design]

# the slice's ports toward fl_top lie on the wire between a unit and fl_top, which takes half of
# its allowance on each side of the slice's edge
proc slice_edge {design name} {
  global boundary_wire
  if {$design ne "fl_slice" || [regexp {^(s_|m_|clk$)} $name]} {
    return 0
  }
  return [expr {$boundary_wire / 2}]
}

# a pair that names a port the design lacks is an error, so that a renamed port is never left
# on the plain budget
set port_names {}
foreach port [concat [all_inputs] [all_outputs]] {
  lappend port_names [bus_name [get_full_name $port]]
}
# a block laid out in place of its unit has only some of the unit's ports
if {![dict exists $inner_blocks $design]} {
  foreach key [dict keys $times] {
    set name [lindex [split $key ,] 1]
    if {[lsearch -exact $port_names $name] < 0} {
      error "fl.sdc: $design has no port $name of an exception pair"
    }
  }
}

# data ports
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  set_input_delay -clock clk_ports -max [expr {[input_budget $design $times $name] - [slice_edge $design $name]}] $port
  set_input_delay -clock clk_ports -min $input_min $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set valid [expr {[output_valid $design $times $name] + [slice_edge $design $name]}]
  set_output_delay -clock clk_ports -max [expr {$clock_period - $valid}] $port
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
