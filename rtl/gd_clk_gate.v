// Clock gate with a latch that is open while the clock is low.
module gd_clk_gate (
    input  wire clk,
    input  wire en,
    output wire gclk
);

`ifdef SYNTHESIS
  // The flow lists ICG cells as dont_use, which only stops the mapper and the resizer from
  // choosing them, so the instance is kept as written.
  (* keep *)
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (1'b0),
      .GCLK(gclk)
  );
`else
  reg en_latch;

  always @* begin
    if (!clk) en_latch = en;
  end

  assign gclk = clk & en_latch;
`endif

endmodule
