// Program memory, record fetch and phase registers of the logic BIST controller.
module gd_lb_prog #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    // APB PROGRAM ACCESS
    input  wire         reg_prog_cmd_valid,
    input  wire         reg_prog_cmd_write,
    input  wire [  7:0] reg_prog_addr,
    input  wire [255:0] reg_prog_wdata,
    output wire [255:0] prog_rdata,

    // RECORD FETCH
    input  wire        reg_start,
    input  wire [ 7:0] seq_start_addr,
    input  wire        seq_fetch_first,
    input  wire        seq_fetch_next,
    output wire        prog_fetch_done,
    output wire        prog_fetch_error,
    output wire        prog_phase_last,
    output wire [23:0] prog_count_m1,

    // PHASE REGISTERS
    output wire                   prog_seed_load,  // header seen with a non-zero seed
    output wire [           63:0] prog_seed,
    output wire [           63:0] prog_golden,
    output wire [(3*((1<<M)-1))-1:0] prog_weights,
    output wire [     (1<<M)-2:0] prog_mask,
    output wire [          183:0] prog_cells
);

  `include "gd_lb_params.vh"

endmodule
