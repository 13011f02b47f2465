# every check, recovery and removal included. The flow sources this file inside a
# procedure, so the timer's variable is named in the global namespace.
set ::sta_recovery_removal_checks_enabled 1

set handle [open $::env(REPORTS_DIR)/signoff.rpt w]

# the worst path of every endpoint, worst first
proc endpoint_paths {corner delay args} {
  return [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
}

# count and sum of the negative slacks
proc negative_slack {ends} {
  set failing 0
  set total 0.0
  foreach end $ends {
    set slack [get_property $end slack]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  return [list $failing $total]
}

# setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [endpoint_paths $corner $delay]
    if {[llength $ends] == 0} {
      puts $handle "corner $corner $check none"
      continue
    }
    set worst [get_property [lindex $ends 0] slack]
    lassign [negative_slack $ends] failing total
    puts $handle [format "corner %s %s wns %.1f tns %.1f failing %d endpoints %d" \
      $corner $check [expr {min($worst, 0.0)}] $total $failing [llength $ends]]
    puts $handle [format "corner %s %s worst %.1f" $corner $check $worst]
  }
}

# release of the asynchronous resets at each corner
set reset_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set ends [endpoint_paths $corner $delay -to $reset_pins]
    if {[llength $ends] == 0} {
      puts $handle "corner $corner $check none"
      continue
    }
    lassign [negative_slack $ends] failing
    puts $handle [format "corner %s %s worst %.1f failing %d endpoints %d" $corner $check \
      [get_property [lindex $ends 0] slack] $failing [llength $ends]]
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set open 0
set nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getBTermCount] + [llength [$net getITerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr open
  }
}
puts $handle "nets $nets unrouted $open"

# cells and area without taps, decaps and fill
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [regexp {^(TAPCELL|DECAP|FILLER)} [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [$block dbuAreaToMicrons [$master getArea]]}]
}
puts $handle [format "cells %d area %.1f" $cells $area]
close $handle
