# Slow-corner timing of the synthesized meter unit

set netlist $::env(KN_STA_NETLIST)
set sdc $::env(KN_STA_SDC)
set report $::env(KN_STA_REPORT)

# Read the slow-corner libraries and the macro
puts "reading libraries"
foreach lib $::env(KN_STA_LIBS) {
  read_liberty $lib
}
puts "reading $netlist"
read_verilog $netlist
link_design kn_mtr
read_sdc $sdc

# Split the paths into flop inputs, macro outputs and the rest
set flops [get_cells -hierarchical -filter "ref_name =~ DFF*"]
set macros [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
set flop_inputs [get_pins -of_objects $flops -filter "direction == input && name == D"]
set macro_outputs [get_pins -of_objects $macros -filter "direction == output"]

# Flop inputs, macro outputs and macro inputs are reported apart
puts "flop inputs"
report_checks -path_delay max -to $flop_inputs -group_path_count 5 -fields {slew cap fanout} \
  -digits 1 > $report
report_checks -path_delay max -to $flop_inputs -format end -group_path_count 1
puts "row reads"
report_checks -path_delay max -from $macro_outputs -group_path_count 2 -digits 1 >> $report
report_checks -path_delay max -from $macro_outputs -format end -group_path_count 1
puts "macro inputs"
set macro_inputs [get_pins -of_objects $macros -filter "direction == input && name != clk"]
report_checks -path_delay max -to $macro_inputs -group_path_count 2 -fields {slew cap fanout} \
  -digits 1 >> $report
report_checks -path_delay max -to $macro_inputs -format end -group_path_count 1
puts "all paths, macro inputs included"
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1 >> $report
report_checks -path_delay min -group_path_count 3 -digits 1 >> $report
report_wns -digits 1
report_tns -digits 1
puts "worst path report in $report"
exit
