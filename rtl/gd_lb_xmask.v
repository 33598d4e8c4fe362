// Unload mask of the logic BIST controller: inactive chains, the phase mask and masked cells.
module gd_lb_xmask #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [(1<<M)-2:0] seq_active,
    input wire [(1<<M)-2:0] prog_mask,
    input wire [     183:0] prog_cells,
    input wire              seq_unload,
    input wire [      12:0] seq_unload_cycle,
    input wire [(1<<M)-2:0] lb_scan_out,

    output wire [(1<<M)-2:0] xm_bits,
    output wire              xm_valid
);

  `include "gd_lb_params.vh"

endmodule
