# kn_top timing at 575 MHz
current_design kn_top

set clk_name core_clock
set clk_period 1739
set io_max [expr $clk_period * 0.3]
set io_min 0

create_clock -name $clk_name -period $clk_period [get_ports clk]

# Ports
set_input_delay -max $io_max -clock $clk_name [all_inputs -no_clocks]
set_input_delay -min $io_min -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

# The reset tree is not buffered before placement, so the asynchronous reset is not timed here
set_false_path -from [get_ports rst_n]

# The synchronized reset is not buffered before placement either, so it is not timed here
set_false_path -through [get_nets rst_n_sync]
