current_design $::env(DESIGN_NAME)

set clk_period 1739
set input_max [expr $clk_period * 0.30]
set input_min [expr $clk_period * 0.05]
set output_max [expr $clk_period * 0.30]
set output_min [expr $clk_period * 0.05]

create_clock -name clk -period $clk_period [get_ports clk]

# Reset is a plain data input, distributed without a buffer tree before placement
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
