current_design kn_eng

set clk_period 1739
set clk_io_pct 0.2

create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max [expr $clk_period * $clk_io_pct] -clock core_clock $data_inputs
set_input_delay -min 0 -clock core_clock $data_inputs
set_output_delay -max [expr $clk_period * $clk_io_pct] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# The reset is unbuffered before placement and is synchronized at the top, so only data
# pins are timed here
set_false_path -from [get_ports rst_n]
