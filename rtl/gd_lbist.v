// Logic BIST controller top: registers, program fetch, sequencer, PRPG, X-mask and MISR.
module gd_lbist #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    // CHAINS
    output wire [(1<<M)-2:0] lb_scan_in,
    output wire              lb_shift_en,
    input  wire [(1<<M)-2:0] lb_scan_out,
    output wire              lb_chain_sel,
    output wire              lb_req_sel,

    // CLOCK CONTROLLER
    output wire lb_capture_req,
    input  wire lb_capture_ack,

    // APB4 SLAVE
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    output wire irq
);

  `include "gd_lb_params.vh"

endmodule
