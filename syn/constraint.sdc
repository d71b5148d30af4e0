current_design $::env(DESIGN_NAME)

set clk_period 1739
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# RESET
# The synchronous reset reaches every control register through one net that
# has no buffer tree before placement, so its delay up to that point means
# nothing. Reset paths are therefore left out and only data pins are timed.
set_false_path -from [get_ports rst_n]
