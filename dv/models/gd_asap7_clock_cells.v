// Port-only views of the ASAP7 cells instanced by the clock wrappers, for elaboration with SYNTHESIS.
(* blackbox *)
module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);
endmodule

(* blackbox *)
module OR2x2_ASAP7_75t_R (
    input  wire A,
    input  wire B,
    output wire Y
);
endmodule

(* blackbox *)
module INVx1_ASAP7_75t_R (
    input  wire A,
    output wire Y
);
endmodule

(* blackbox *)
module AO22x1_ASAP7_75t_R (
    input  wire A1,
    input  wire A2,
    input  wire B1,
    input  wire B2,
    output wire Y
);
endmodule
