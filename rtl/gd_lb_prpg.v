// PRPG, phase shifter and weighting that drive the chain inputs of the logic BIST controller.
module gd_lb_prpg #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [             (1<<M)-2:0] seq_active,
    input wire [                   63:0] prog_seed,
    input wire [(3*((1<<M)-1))-1:0] prog_weights,
    input wire                           prog_seed_load,
    input wire                           seq_shift,
    input wire                           seq_flush,

    output wire [(1<<M)-2:0] lb_scan_in,
    output wire              lb_shift_en
);

  `include "gd_lb_params.vh"
  `include "gd_lb_tables.vh"

endmodule
