# Slow-corner flop-to-flop timing of the synthesized receive unit

# Read the slow-corner libraries and the queue macro
puts "reading libraries"
foreach lib $::env(KN_STA_LIBS) {
  read_liberty $lib
}
puts "reading $::env(KN_STA_NETLIST)"
read_verilog $::env(KN_STA_NETLIST)
link_design kn_rx
read_sdc $::env(KN_STA_SDC)

# Report flop-to-flop paths apart, because port paths carry the assumed input delay
set flops [get_cells -hierarchical -filter "ref_name =~ DFF*"]
set clocks [get_pins -of_objects $flops -filter "direction == input && name == CLK"]
set inputs [get_pins -of_objects $flops -filter "direction == input && name == D"]
puts "flop to flop"
report_checks -path_delay max -from $clocks -to $inputs -group_path_count 5 -digits 1 > $::env(KN_STA_REPORT)
report_checks -path_delay max -from $clocks -to $inputs -format end -group_path_count 5
