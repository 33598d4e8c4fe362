current_design $::env(DESIGN_NAME)

# CLOCK
# One clock runs the codec, the tester channels, scan shift and the APB slave.
set clk_period 2780
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
