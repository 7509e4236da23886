# Slow-corner timing of the synthesized engine

set netlist $::env(KN_STA_NETLIST)
set sdc $::env(KN_STA_SDC)
set report $::env(KN_STA_REPORT)

# Read the slow-corner libraries and the macro
foreach lib $::env(KN_STA_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design kn_eng
read_sdc $sdc

# Report the worst paths
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1 > $report
report_wns
report_tns
puts "worst path report in $report"
exit
