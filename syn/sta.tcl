# Slow-corner timing of a synthesized netlist

set top $::env(KN_STA_TOP)
set netlists $::env(KN_STA_NETLISTS)
set report $::env(KN_STA_REPORT)
set units $::env(KN_STA_UNITS)
set unit_flop_pins [dict create]

# Read the slow-corner libraries and the macros
puts "reading libraries"
foreach lib $::env(KN_STA_LIBS) {
  read_liberty $lib
}
set missing 0
foreach netlist $netlists {
  if {![file exists $netlist]} {
    puts "error: no netlist $netlist"
    set missing 1
    continue
  }
  puts "reading $netlist"
  read_verilog $netlist
}
link_design $top

# A module without a netlist becomes an empty black box in the link. Time the rest, then fail.
set black_boxes [get_cells -hierarchical -filter "is_hierarchical == 0 && ref_name =~ kn_*" *]
foreach cell $black_boxes {
  puts "error: no netlist for [get_full_name $cell] ([get_property $cell ref_name]), its paths are not timed"
  set missing 1
}
read_sdc $::env(KN_STA_SDC)

# Count cells, flops and macros
proc leaf_cells {filter} {
  return [get_cells -hierarchical -filter "is_hierarchical == 0 && $filter" *]
}
set cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set flops [leaf_cells "ref_name =~ DFF*"]
set macros [leaf_cells "ref_name =~ fake*"]
puts [format "cells: %d (%d flops, %d macros)" [llength $cells] [llength $flops] [llength $macros]]

# List the macros by type
set macro_count [dict create]
foreach macro $macros {
  dict incr macro_count [get_property $macro ref_name]
}
foreach type [lsort [dict keys $macro_count]] {
  puts [format "macro: %-22s %4d" $type [dict get $macro_count $type]]
}
set macro_lines {}
foreach macro $macros {
  lappend macro_lines [format "macro instance: %s %s" [get_full_name $macro] [get_property $macro ref_name]]
}
puts [join [lsort $macro_lines] "\n"]

# Print the first of a list of paths as one line, or the given text when there is none
proc print_path {label paths none} {
  if {[llength $paths] == 0} {
    puts [format "worst %-28s %s" $label $none]
    return
  }
  set path [lindex $paths 0]
  puts [format "worst %-28s slack %8.1f ps  from %s  to %s" $label \
    [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# Print the worst path into a set of data pins as one line
proc worst_path {label pins} {
  if {[llength $pins] == 0} {
    puts [format "worst %-28s no endpoints" $label]
    return
  }
  print_path $label [find_timing_paths -path_delay max -to $pins -group_path_count 1] unconstrained
}

# Time data pins only, because resets are not buffered before placement
set flop_inputs [get_pins -of_objects $flops -filter "direction == input && name == D"]
set macro_inputs [get_pins -of_objects $macros -filter "direction == input && name != clk"]
worst_path "flop inputs" $flop_inputs
worst_path "macro inputs" $macro_inputs
worst_path "output ports" [all_outputs]

# Print the worst path from an input port to an output port, which a unit's budgets leave no time
print_path "input to output ports" [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
  -to [all_outputs] -group_path_count 1] "no paths"

# Report each unit's cells, flops and macro inputs apart
foreach unit $units {
  if {![get_property [get_cells $unit] is_hierarchical]} {
    puts [format "unit %-10s no netlist" $unit]
    dict set unit_flop_pins $unit {}
    continue
  }
  current_instance $unit
  set unit_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
  set unit_flops [leaf_cells "ref_name =~ DFF*"]
  set unit_macros [leaf_cells "ref_name =~ fake*"]
  current_instance
  puts [format "unit %-10s cells %8d  flops %7d  macros %3d" $unit [llength $unit_cells] \
    [llength $unit_flops] [llength $unit_macros]]
  worst_path "$unit flop inputs" \
    [get_pins -of_objects $unit_flops -filter "direction == input && name == D"]
  worst_path "$unit macro inputs" \
    [get_pins -of_objects $unit_macros -filter "direction == input && name != clk"]
  dict set unit_flop_pins $unit [get_pins -of_objects $unit_flops -filter "direction == input && name == D"]
}

# Write the full worst paths to the report
proc report_paths {direction pins count report} {
  if {[llength $pins] > 0} {
    report_checks -path_delay max $direction $pins -group_path_count $count -fields {fanout} -digits 1 >> $report
  }
}
close [open $report w]
report_paths -to $flop_inputs 10 $report
report_paths -to $macro_inputs 5 $report
report_paths -to [all_outputs] 5 $report
foreach unit $units {
  report_paths -to [dict get $unit_flop_pins $unit] 1 $report
}
report_tns -digits 1
puts "worst paths in $report"
if {$missing} {
  puts "error: the timing is incomplete"
  exit 1
}
exit
