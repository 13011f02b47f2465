# gatesyn tools/synth.tcl TOP LIST SDC OUT THREADS KEEP LIB..

lassign $argv top list sdc out threads keep
set libs [lrange $argv 6 end]
file mkdir $out

# file lists
proc list_words {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  return $words
}

proc read_list {path} {
  global sources defines
  set words [list_words $path]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_list [lindex $words $i]
    } elseif {[string match "+define+*" $word]} {
      foreach name [lrange [split $word +] 2 end] {
        if {$name ne ""} { lappend defines $name }
      }
    } elseif {[string match "+*" $word] || [string match "-*" $word]} {
      puts stderr "synth: unknown word $word in $path"
      exit 1
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set defines {}
read_list $list

# libraries and design
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

# Weak and scan cells are barred as in the layout flow's platform settings,
# so that the netlist keeps to the cells that the router will accept.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# A floor frees the period but earns nothing below it, so that the design is built for the
# clock as under a trade-off. A build that is given the clock and judges it out of reach by a
# quick estimate builds every path only as fast as that estimate (FLOW-042).
set floor ""
if {[info exists ::env(SYNTH_FLOOR)] && $::env(SYNTH_FLOOR) ne ""} {
  set floor $::env(SYNTH_FLOOR)
  set_free_period -least $floor
}

set options [list -top $top]
foreach name $defines {
  lappend options -define $name
}
read_rtl {*}$options {*}$sources
if {$keep ne "" && $keep ne "-"} {
  set_keep_hierarchy [split $keep ,]
}
set_design_rules -same_polarity
read_sdc $sdc

# The inner stages guide the equivalence check and leave the netlist as it is. A trade-off
# frees the period, so the run shows the least period that the design reaches.
set synth_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
set tradeoff ""
if {[info exists ::env(SYNTH_TRADEOFF)] && $::env(SYNTH_TRADEOFF) ne ""} {
  set tradeoff $::env(SYNTH_TRADEOFF)
  lappend synth_options -tradeoff $tradeoff
}
synthesize {*}$synth_options

# reports
write_netlist $out/netlist.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 1000 -format end > $out/ends.txt
report_estimate -path_count 4 > $out/estimate.txt

# The estimate counts the buffers, wires and clock tree that layout adds, as
# the closing note of the run does. The ideal-clock slack leaves wide nets
# unbuffered, so it is reported beside it but does not decide.
set handle [open $out/estimate.txt r]
set estimate ""
set worst_path ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.* slack (-?[0-9.]+)$} $line -> from to slack]} {
    if {$estimate eq "" || $slack < $estimate} {
      set estimate $slack
      set worst_path "$from -> $to"
    }
  }
}
close $handle
if {$estimate eq ""} {
  puts stderr "synth: no timed path in the estimate of $top"
  exit 1
}

set counts [dict create]
set handle [open $out/results.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> name value]} {
    dict set counts $name $value
  }
}
close $handle
foreach name {cells registers area} {
  if {![dict exists $counts $name]} {
    puts stderr "synth: no $name in the results of $top"
    exit 1
  }
}

set handle [open $out/summary.txt w]
puts $handle "top $top"
puts $handle "cells [dict get $counts cells]"
puts $handle "registers [dict get $counts registers]"
puts $handle "area [dict get $counts area]"
puts $handle "estimate_slack [format %.1f $estimate]"
puts $handle "ideal_slack [format %.1f [worst_slack]]"
puts $handle "worst_path $worst_path"
close $handle

# cells, registers and area of each kept module
set handle [open $out/cells.txt r]
set module ""
set modules {}
foreach line [split [read $handle] "\n"] {
  if {[regexp {^=== (.+) ===$} $line -> name]} {
    set module [expr {[string match "* *" $name] ? "" : $name}]
    if {$module ne ""} {
      lappend modules $module
      set unit_registers($module) 0
    }
  } elseif {$module eq ""} {
    continue
  } elseif {[regexp {^\s+([0-9]+)\s+([0-9.]+) cells$} $line -> count area]} {
    set unit_cells($module) $count
    set unit_area($module) $area
  } elseif {[regexp {^\s+([0-9]+)\s+[0-9.]+\s+(DFF|DHL|DLL|SDF)\S*$} $line -> count]} {
    incr unit_registers($module) $count
  }
}
close $handle
set handle [open $out/units.txt w]
foreach module $modules {
  if {![info exists unit_cells($module)]} {
    puts stderr "synth: no cell count for $module"
    exit 1
  }
  puts $handle "$module $unit_cells($module) $unit_registers($module) $unit_area($module)"
}
close $handle

# Every report is written, so the run has finished whatever its slack. The
# gate-level runs reuse a netlist only from a finished run.
close [open $out/finished w]

if {($tradeoff eq "" || $floor ne "") && $estimate < 0} {
  puts stderr "synth: $top misses the clock by [format %.1f [expr {-$estimate}]] ps"
  exit 1
}
