// Clock output of one domain: fast and slow gates, their OR and the mode mux.
module gd_occ_clkout (
    input  wire dom_clk_in,
    input  wire clk,
    input  wire test_mode,
    input  wire fast_en,
    input  wire slow_en,
    output wire dom_clk_out
);

  wire fast_gclk;
  wire slow_gclk;
  wire test_clk;

  // GATES
  gd_clk_gate u_fast_gate (
      .clk (dom_clk_in),
      .en  (fast_en),
      .gclk(fast_gclk)
  );

  gd_clk_gate u_slow_gate (
      .clk (clk),
      .en  (slow_en),
      .gclk(slow_gclk)
  );

  gd_clk_or u_or (
      .clk_a  (fast_gclk),
      .clk_b  (slow_gclk),
      .clk_out(test_clk)
  );

  // MODE MUX
  gd_clk_mux u_mux (
      .clk_0  (dom_clk_in),
      .clk_1  (test_clk),
      .sel    (test_mode),
      .clk_out(dom_clk_out)
  );

endmodule
