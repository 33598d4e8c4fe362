// Edge-triggered models of the ASAP7 flops in the netlist, for Verilator only.

// The PDK models build these flops from sequential UDPs. Verilator evaluates those
// in an order that lets a new Q reach the next flop on the same edge, so a
// three-flop reset synchronizer releases in one clock.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// SETN wins when both controls are low, as in the PDK table.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire RESETN,
    input wire SETN,
    input wire CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
