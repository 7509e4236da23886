# Layout constraints after the floorplan

# Drop the synthesis false path on the reset at the end of the floorplan, so that placement, clock
# tree synthesis and routing repair and report its recovery and removal checks. The floorplan still
# keeps it because the reset net drives every flop unbuffered until placement repairs its fanout.
puts "timing the reset from placement on"
unset_path_exceptions -from [get_ports rst_n]

# Give the port delays of the unit's SDC again (inputs 40% and outputs 60% of the period at most,
# 0 at least), relative to the clock at a flop of the unit. After clock tree synthesis the
# neighbouring units launch and capture through a clock tree like this one, while delays
# relative to the ideal clock edge would need hold buffers as long as the tree's insertion delay
# on every input. Before clock tree synthesis the clock is ideal, so the delays are unchanged
# there.
set clock [get_clocks core_clock]
set io_input [expr {[get_property $clock period] * 0.4}]
set io_output [expr {[get_property $clock period] * 0.6}]
set reference [lindex [all_registers -clock_pins -edge_triggered] 0]
puts "port delays relative to the clock at [get_full_name $reference]"
set_input_delay -max $io_input -clock $clock -reference_pin $reference [all_inputs -no_clocks]
set_input_delay -min 0 -clock $clock -reference_pin $reference [all_inputs -no_clocks]
set_output_delay -max $io_output -clock $clock -reference_pin $reference [all_outputs]
set_output_delay -min 0 -clock $clock -reference_pin $reference [all_outputs]
