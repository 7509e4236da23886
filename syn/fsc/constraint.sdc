# kn_fsc timing at 575 MHz
current_design kn_fsc

set clk_name core_clock
set clk_period 1739

# Split the period between a driving unit (40%) and the unit that receives its output (60%)
set io_input [expr $clk_period * 0.4]
set io_output [expr $clk_period * 0.6]
set io_min 0

create_clock -name $clk_name -period $clk_period [get_ports clk]

# Ports
set_input_delay -max $io_input -clock $clk_name [all_inputs -no_clocks]
set_input_delay -min $io_min -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_output -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

# The reset tree is not buffered before placement, so the asynchronous reset is not timed here
set_false_path -from [get_ports rst_n]
