# gatesyn script: synthesis of one top module at the slow corner
#
# Settings come from the environment (README.rst lists them). summary.txt
# gets plain lines for syn/report.py: top, clock_ps, slack_ps, area_um2,
# macro_area_um2, cells, registers, "macro CELL COUNT", "path SLACK START END"
# for the worst path and "end SLACK END" for the next four register names.

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

# File lists: one word a line, // comments, nested -f, +define+NAME
proc read_list {path files_var defines_var} {
  upvar $files_var files
  upvar $defines_var defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      read_list $nested files defines
    } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split $names "+"] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } else {
      lappend files $line
    }
  }
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
file mkdir $out

foreach lib [setting SYN_LIBS] {
  read_liberty $lib
}
set_thread_count [setting SYN_THREADS 1]

set files {}
set defines [setting SYN_DEFINES " "]
foreach source [setting SYN_SOURCES] {
  if {[string match "*.f" $source]} {
    read_list $source files defines
  } else {
    lappend files $source
  }
}
set define_words {}
foreach name [lsort -unique [string trim $defines]] {
  lappend define_words -define $name
}
read_rtl -top $top -ignore_assertions {*}$define_words {*}$files

# Kept modules
#
# SYN_KEEP modules are built once and placed in every instance, so that a unit
# with many copies of one flop array does not rebuild each copy. SYN_KEEP_IN_PLACE
# modules keep their ports but each place is built with the timing around it,
# which may write variants (m$1). The in-place form holds for every kept module
# of the run, so beside SYN_KEEP those are built once as well. A name that no
# instance uses stops the run while a pattern that fits none only warns, so the
# in-place names go as NAME* patterns.
set kept [string trim [setting SYN_KEEP " "]]
set kept_in_place {}
foreach name [setting SYN_KEEP_IN_PLACE " "] {
  lappend kept_in_place "$name*"
}
if {$kept ne ""} {
  set_keep_hierarchy -ports {*}$kept {*}$kept_in_place
} elseif {$kept_in_place ne ""} {
  set_keep_hierarchy -in_place {*}$kept_in_place
}

set_dont_use [setting SYN_DONT_USE]
set_design_rules -same_polarity
read_sdc [setting SYN_SDC]

# Inner stages for the equivalence checker; they leave the netlist as it is
set stages [setting SYN_STAGES " "]
if {[string trim $stages] ne ""} {
  file delete -force $stages
  synthesize -stages $stages
} else {
  synthesize
}

report_results
report_memories
report_checks -path_count 20 -format end
report_checks
report_estimate -path_count 2
write_netlist $out/netlist.v

# Summary
#
# Register pins carry the bit's cell tag ($_DFF..) and the pin; the summary
# keeps the register name alone, and drops the wrapper's instance name.
proc plain_name {pin} {
  set name [get_full_name $pin]
  if {[regexp {^(.*?)\$_} $name -> register]} {
    set name $register
  }
  regsub {^u_unit\.} $name "" name
  return $name
}

proc pin_slack {pin} {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack >= 1e29} {
    return ""
  }
  return $slack
}

# Start of the worst path: among the fan-in of the worst end, the start
# whose output is latest. This holds for the worst end alone, since a start's
# slack is that of its worst end.
proc path_start {end_pin} {
  set best ""
  set best_slack ""
  foreach start [get_fanin -to $end_pin -startpoints_only] {
    set candidates [list $start]
    if {![get_property $start is_port]} {
      set candidates [get_pins -quiet -of_objects [get_cells -of_objects $start] \
        -filter "direction == output"]
    }
    foreach candidate $candidates {
      set slack [pin_slack $candidate]
      if {$slack ne "" && ($best_slack eq "" || $slack < $best_slack)} {
        set best $candidate
        set best_slack $slack
      }
    }
  }
  if {$best eq ""} {
    return "unknown"
  }
  return [plain_name $best]
}

set ends {}
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [pin_slack $pin]
  if {$slack ne ""} {
    lappend ends [list $slack $pin]
  }
}
set ends [lsort -real -index 0 $ends]

set summary [open $out/summary.txt w]
puts $summary "top $top"
foreach clock [all_clocks] {
  puts $summary "clock_ps [format %.0f [get_property $clock period]]"
}
set worst [worst_slack]
if {$worst >= 1e29} {
  puts $summary "slack_ps none"
} else {
  puts $summary "slack_ps [format %.1f $worst]"
}

set area 0.0
set macro_area 0.0
set cell_count 0
array set macros {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set cell_area [get_property $cell area]
  set area [expr {$area + $cell_area}]
  incr cell_count
  if {[get_property $cell is_macro]} {
    set macro_area [expr {$macro_area + $cell_area}]
    set ref [get_property $cell ref_name]
    if {![info exists macros($ref)]} {
      set macros($ref) 0
    }
    incr macros($ref)
  }
}
puts $summary "area_um2 [format %.1f $area]"
puts $summary "macro_area_um2 [format %.1f $macro_area]"
puts $summary "cells $cell_count"
set register_count 0
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    incr register_count
  }
}
puts $summary "registers $register_count"
foreach ref [lsort [array names macros]] {
  puts $summary "macro $ref $macros($ref)"
}

# Worst path, then the worst ends of four more register or port names
set named {}
foreach end $ends {
  lassign $end slack pin
  set name [plain_name $pin]
  regsub {\[[0-9]+\]$} $name "" group
  if {[lsearch -exact $named $group] >= 0} {
    continue
  }
  if {$named eq ""} {
    puts $summary "path [format %.1f $slack] [path_start $pin] $name"
  } else {
    puts $summary "end [format %.1f $slack] $name"
  }
  lappend named $group
  if {[llength $named] == 5} {
    break
  }
}
close $summary
