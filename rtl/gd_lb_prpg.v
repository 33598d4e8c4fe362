// PRPG, phase shifter and weighting that drive the chain inputs of the logic BIST controller.
module gd_lb_prpg #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [        (1<<M)-2:0] seq_active,
    input wire [              63:0] prog_seed,
    input wire [(3*((1<<M)-1))-1:0] prog_weights,
    input wire                      prog_seed_load,
    input wire                      seq_shift,
    input wire                      seq_flush,

    output wire [(1<<M)-2:0] lb_scan_in,
    output wire              lb_shift_en
);

  `include "gd_lb_params.vh"
  `include "gd_lb_tables.vh"

  localparam integer TAPS = 3;
  localparam integer TAP_W = 6;
  localparam integer OUTPUT_BITS = TAPS * TAP_W;
  localparam integer CHAIN_BITS = LB_PS_OUTPUTS * OUTPUT_BITS;

  // Weighted chain input for one code from the four phase shifter outputs.
  function weighted_bit;
    input [LB_WEIGHT_W-1:0] code;
    input [LB_PS_OUTPUTS-1:0] phase;
    begin
      case (code)
        WEIGHT_QUARTER:            weighted_bit = &phase[1:0];
        WEIGHT_THREE_QUARTERS:     weighted_bit = |phase[1:0];
        WEIGHT_EIGHTH:             weighted_bit = &phase[2:0];
        WEIGHT_SEVEN_EIGHTHS:      weighted_bit = |phase[2:0];
        WEIGHT_SIXTEENTH:          weighted_bit = &phase[3:0];
        WEIGHT_FIFTEEN_SIXTEENTHS: weighted_bit = |phase[3:0];
        default:                   weighted_bit = phase[0];  // codes 0 and 7
      endcase
    end
  endfunction

  // PRPG
  reg  [LB_SIG_W-1:0] prpg_q;
  wire [LB_SIG_W-1:0] prpg_step;

  assign prpg_step = {prpg_q[LB_SIG_W-2:0], 1'b0} ^ (prpg_q[LB_SIG_W-1] ? LB_POLY_LOW : {LB_SIG_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prpg_q <= {LB_SIG_W{1'b0}};
    else if (prog_seed_load) prpg_q <= prog_seed;
    else if (seq_shift && !seq_flush) prpg_q <= prpg_step;
  end

  // PHASE SHIFTER AND WEIGHTS
  wire [LB_NCH-1:0] weighted;

  genvar j;
  genvar i;
  generate
    for (j = 0; j < LB_NCH; j = j + 1) begin : g_chain
      wire [LB_PS_OUTPUTS-1:0] phase;

      for (i = 0; i < LB_PS_OUTPUTS; i = i + 1) begin : g_output
        localparam integer LSB = j * CHAIN_BITS + i * OUTPUT_BITS;
        localparam [TAP_W-1:0] TAP0 = LB_PS_TAPS[LSB+:TAP_W];
        localparam [TAP_W-1:0] TAP1 = LB_PS_TAPS[LSB+TAP_W+:TAP_W];
        localparam [TAP_W-1:0] TAP2 = LB_PS_TAPS[LSB+2*TAP_W+:TAP_W];

        assign phase[i] = prpg_q[TAP0] ^ prpg_q[TAP1] ^ prpg_q[TAP2];
      end

      assign weighted[j] = weighted_bit(prog_weights[j*LB_WEIGHT_W+:LB_WEIGHT_W], phase);
    end
  endgenerate

  // CHAIN INPUTS
  reg [LB_NCH-1:0] scan_in_q;
  reg              shift_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_in_q  <= {LB_NCH{1'b0}};
      shift_en_q <= 1'b0;
    end else begin
      shift_en_q <= seq_shift;
      if (seq_shift) scan_in_q <= seq_flush ? {LB_NCH{1'b0}} : (weighted & seq_active);
    end
  end

  assign lb_scan_in  = scan_in_q;
  assign lb_shift_en = shift_en_q;

endmodule
