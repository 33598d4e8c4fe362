// Bound assertions of the clock output of one domain.
module gd_occ_clkout_chk (
    input logic dom_clk_in,
    input logic clk,
    input logic test_mode,
    input logic fast_en,
    input logic slow_en,
    input logic dom_clk_out
);

  // Each clock is used only as a clock here. The sampled output is its level just before the edge.
  // A change of test_mode outside a reset switches the mux at any time, so the mission checks
  // start two edges after it.

  // MISSION MODE
  a_mission_low_before_rise :
  assert property (@(posedge dom_clk_in) !test_mode && !$past(
      test_mode
  ) && !$past(
      test_mode, 2
  ) |-> !dom_clk_out);

  a_mission_high_before_fall :
  assert property (@(negedge dom_clk_in) !test_mode && !$past(
      test_mode
  ) && !$past(
      test_mode, 2
  ) |-> dom_clk_out);

  // TEST MODE
  a_gates_exclusive :
  assert property (@(posedge clk) test_mode |-> !(fast_en && slow_en));

  a_slow_pulse_passes :
  assert property (@(negedge clk) test_mode && $past(test_mode) && $past(slow_en) |-> dom_clk_out);

endmodule

bind gd_occ_clkout gd_occ_clkout_chk u_clkout_chk (
    .dom_clk_in (dom_clk_in),
    .clk        (clk),
    .test_mode  (test_mode),
    .fast_en    (fast_en),
    .slow_en    (slow_en),
    .dom_clk_out(dom_clk_out)
);
