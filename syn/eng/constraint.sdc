current_design kn_eng

set clk_period 1739

# Split the period between a driving unit (40%) and the unit that receives its output (60%)
set io_input [expr $clk_period * 0.4]
set io_output [expr $clk_period * 0.6]
set io_min 0

create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $io_input -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_output -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The reset is unbuffered before placement and is synchronized at the top, so only data
# pins are timed here
set_false_path -from [get_ports rst_n]
