// OR of two clocks.
module gd_clk_or (
    input  wire clk_a,
    input  wire clk_b,
    output wire clk_out
);

`ifdef SYNTHESIS
  (* keep *)
  OR2x2_ASAP7_75t_R u_or (
      .A(clk_a),
      .B(clk_b),
      .Y(clk_out)
  );
`else
  assign clk_out = clk_a | clk_b;
`endif

endmodule
