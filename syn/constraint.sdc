current_design $::env(DESIGN_NAME)

# CLOCK
# One clock runs the codec, the tester channels, scan shift, the line buffers and the APB slaves.
set clk_period 2780
create_clock -name clk -period $clk_period [get_ports clk]

# ON-CHIP CLOCK CONTROLLER
# Each functional clock enters on dom_clk_in, up to 1 GHz and asynchronous to clk. Every crossing
# between clk and a domain clock goes through a two-flop synchronizer (fire, done, closed and the
# reset of each pulse generator) or is a quasi-static level (the capture fields, which are set
# before fire rises and held while it is high), so the clocks are asynchronous groups.
# test_mode is held at 1 to time test mode, where the gated clocks pass through the OR and the mux.
# Mission mode is the same path through the mux from dom_clk_in to dom_clk_out. No flop of the block
# is clocked by a gated clock, so no generated clock is needed.
if {$::env(DESIGN_NAME) eq "gd_occ"} {
  set dom_clk_period 1000
  set clock_groups [list -group clk]
  foreach port [get_ports {dom_clk_in[*]}] {
    regexp {\[([0-9]+)\]} [get_name $port] -> domain
    create_clock -name dom_clk$domain -period $dom_clk_period $port
    lappend clock_groups -group dom_clk$domain
  }
  set_clock_groups -asynchronous {*}$clock_groups
  set_case_analysis 1 [get_ports test_mode]
}

# PORT DELAYS
set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min 0

# The domain clock outputs of the clock controller are clocks and have no delay of their own.
set data_inputs [all_inputs -no_clocks]
set data_outputs {}
foreach port [all_outputs] {
  if {![string match {dom_clk_out*} [get_name $port]]} {
    lappend data_outputs $port
  }
}
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# UNIT RUNS
# A unit laid out alone is driven and loaded by flops of the same clock tree inside its block, so its
# port delays are taken from the clock pin of one of its own flops. Against the ideal clock at the
# port, the insertion delay of a unit's own tree shows as a hold violation that the block never has.
# The block tops keep the ideal clock at their ports.
if {[lsearch -exact {gd_codec gd_lbist gd_chain_mux gd_mbist gd_occ} $::env(DESIGN_NAME)] < 0} {
  set reference_pin [lindex [all_registers -clock_pins] 0]
  set_input_delay -clock clk -max $input_max -reference_pin $reference_pin $data_inputs
  set_input_delay -clock clk -min $input_min -reference_pin $reference_pin $data_inputs
  set_output_delay -clock clk -max $output_max -reference_pin $reference_pin $data_outputs
  set_output_delay -clock clk -min $output_min -reference_pin $reference_pin $data_outputs
}
