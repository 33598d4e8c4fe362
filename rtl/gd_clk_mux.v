// Two-input clock mux on a static select.
module gd_clk_mux (
    input  wire clk_0,
    input  wire clk_1,
    input  wire sel,
    output wire clk_out
);

`ifdef SYNTHESIS
  // The library has no mux cell, so the mux is an AO22 with an inverted select.
  wire sel_n;

  (* keep *)
  INVx1_ASAP7_75t_R u_inv (
      .A(sel),
      .Y(sel_n)
  );

  (* keep *)
  AO22x1_ASAP7_75t_R u_ao (
      .A1(clk_0),
      .A2(sel_n),
      .B1(clk_1),
      .B2(sel),
      .Y (clk_out)
  );
`else
  assign clk_out = sel ? clk_1 : clk_0;
`endif

endmodule
