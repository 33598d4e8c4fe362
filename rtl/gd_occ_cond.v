// Condition chain of the clock controller and the choice of the capture condition bits.
module gd_occ_cond #(
    parameter integer NDOM = 4
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              shift,
    input  wire              cond_si,
    output wire              cond_so,
    input  wire              cfg_chain,
    input  wire [NDOM*4-1:0] cfg_cond,
    output wire [NDOM*4-1:0] cond_bits
);

  `include "gd_occ_params.vh"

  reg [OCC_COND_W-1:0] chain_q;

  // CHAIN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= {OCC_COND_W{1'b0}};
    end else if (shift) begin
      chain_q <= {cond_si, chain_q[OCC_COND_W-1:1]};
    end
  end

  assign cond_so   = chain_q[0];

  // SOURCE
  assign cond_bits = cfg_chain ? chain_q : cfg_cond;

endmodule
