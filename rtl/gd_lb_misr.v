// Space compactor, MISR and golden compare of the logic BIST controller.
module gd_lb_misr #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [(1<<M)-2:0] xm_bits,
    input wire              xm_valid,
    input wire              seq_misr_clear,
    input wire [      63:0] prog_golden,

    output wire [63:0] misr_signature,
    output wire        misr_equal
);

  `include "gd_lb_params.vh"
  `include "gd_lb_tables.vh"

endmodule
