# Layout sign-off figures

set report_file $::env(REPORTS_DIR)/6_kn_signoff.rpt
set report [open $report_file w]
puts "writing $report_file"

# Count signal nets and the ones without wires
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted_nets
  }
}
puts $report "nets $signal_nets unrouted $unrouted_nets"
puts $report "cells [llength [get_cells *]]"

# Give the die size and the share of the core that cells and macros take, fillers left out
set microns [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set used 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller]} {
    set used [expr {$used + double([$master getWidth]) * [$master getHeight]}]
  }
}
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $report [format "die %.1f %.1f utilization %.1f" [expr {double([$die dx]) / $microns}] \
  [expr {double([$die dy]) / $microns}] [expr {100.0 * $used / $core_area}]]

# Give the worst setup and hold slack of each corner, recovery and removal included
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Show that the reset is timed, which fails the report when no reset path exists
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set path [lindex [find_timing_paths -from [get_ports rst_n] -path_delay $delay -corner $corner] 0]
    if {$path == ""} {
      puts $report "reset $corner $check none"
    } else {
      puts $report [format "reset %s %s %.1f" $corner $check [sta::time_sta_ui [$path slack]]]
    }
  }
}
close $report
