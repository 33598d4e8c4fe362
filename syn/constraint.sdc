current_design $::env(DESIGN_NAME)

# CLOCK
# One clock runs the codec, the tester channels, scan shift, the line buffers and the APB slaves.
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

# UNIT RUNS
# A unit laid out alone is driven and loaded by flops of the same clock tree inside its block, so its
# port delays are taken from the clock pin of one of its own flops. Against the ideal clock at the
# port, the insertion delay of a unit's own tree shows as a hold violation that the block never has.
# The block tops keep the ideal clock at their ports.
if {[lsearch -exact {gd_codec gd_lbist gd_chain_mux gd_mbist} $::env(DESIGN_NAME)] < 0} {
  set reference_pin [lindex [all_registers -clock_pins] 0]
  set_input_delay -clock clk -max $input_max -reference_pin $reference_pin $data_inputs
  set_input_delay -clock clk -min $input_min -reference_pin $reference_pin $data_inputs
  set_output_delay -clock clk -max $output_max -reference_pin $reference_pin [all_outputs]
  set_output_delay -clock clk -min $output_min -reference_pin $reference_pin [all_outputs]
}
