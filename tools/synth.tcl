# synthesis of one top for one build, all inputs from the environment:
#   FL_TOP, FL_BUILD (0 large, 1 small, 2 formal), FL_FILELIST, FL_SDC, FL_LIBS (cells first,
#   macros last, because the first Liberty file sets the time unit), FL_OUT (netlist),
#   FL_THREADS (optional), FL_DONT_USE (optional), FL_KEEP (modules built as blocks with the
#   ports of the text, optional), FL_BOXES (modules read as black boxes, optional),
#   FL_STAGES (folder for the inner stages that guide an equivalence check, optional),
#   FL_MEMORY_LIMIT (bits, optional; only for a trial, as arrays over 4,096 bits belong behind the
#   RAM wrappers), FL_FEEDTHROUGH (1 lists every path from an input port to an output port,
#   optional)

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

# file list: one path or +incdir+ per line, relative to the list
proc read_list {path} {
  set base [file dirname [file normalize $path]]
  set files {}
  set incdirs {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match {+incdir+*} $line]} {
      foreach dir [split [string range $line 8 end] "+"] {
        if {$dir ne ""} {
          lappend incdirs [file join $base $dir]
        }
      }
    } else {
      lappend files [file join $base $line]
    }
  }
  close $handle
  return [list $files $incdirs]
}

# the report reader finds each report by this line
proc section {name} {
  puts "#### $name"
}

set top [need FL_TOP]
set build [need FL_BUILD]
set out [need FL_OUT]
set sdc [need FL_SDC]

set_thread_count [env_or FL_THREADS 2]

foreach lib [need FL_LIBS] {
  read_liberty $lib
}
set dont_use [env_or FL_DONT_USE ""]
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

lassign [read_list [need FL_FILELIST]] files incdirs
set args [list -top $top -parameter BUILD=$build -define FL_SYNTH_MACROS=1]
foreach dir $incdirs {
  lappend args -include $dir
}
foreach module [env_or FL_BOXES ""] {
  lappend args -blackbox $module
}
read_rtl {*}$args {*}$files

set_design_rules -same_polarity
# kept modules are built apart, so that nothing crosses their borders, as in a layout unit by
# unit, and the estimate gives each its own paths
set kept [env_or FL_KEEP ""]
if {$kept ne ""} {
  set_keep_hierarchy -ports {*}$kept
}
set memory_limit [env_or FL_MEMORY_LIMIT ""]
if {$memory_limit ne ""} {
  puts "memory limit raised to $memory_limit bits for a trial"
  set_memory_limit $memory_limit
}
link_design $top
read_sdc $sdc

set stages [env_or FL_STAGES ""]
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

section results
report_results
section estimate
report_estimate -path_count 4

# every input bus to every output it reaches without a register, one line for each output bit
# and bus; the report reader checks them against the exception pairs of the constraints
if {[env_or FL_FEEDTHROUGH 0]} {
  section feedthrough
  set buses [dict create]
  foreach port [all_inputs] {
    set name [get_full_name $port]
    if {$name ne "clk"} {
      dict lappend buses [regsub {\[[0-9]+\]$} $name ""] $port
    }
  }
  set outputs [all_outputs]
  if {[llength $outputs] > 0} {
    dict for {bus ports} $buses {
      report_checks -from $ports -to $outputs -format end -path_count 100000 -as_given
    }
  }
}

section memories
report_memories
section cells
report_cell_usage
section end

write_verilog $out
