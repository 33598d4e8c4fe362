// APB4 register file of the logic BIST controller: control, configuration, status, errors, results and program staging.
module gd_lb_regs #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,              // register domain
    input wire rst_early_n,
    input wire ctl_rst_n,          // controller domain
    input wire ctl_rst_early_n,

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

    // CONFIGURATION AND CONTROL
    output wire [ 8:0] reg_chains,
    output wire [12:0] reg_length_m1,
    output wire [ 2:0] reg_cadence_m1,
    output wire [ 9:0] reg_window,
    output wire [ 7:0] reg_start_addr,
    output wire        reg_stop_on_fail,
    output wire        reg_start,         // accepted start, access cycle
    output wire        reg_abort,         // accepted abort, access cycle

    // PROGRAM ACCESS
    output wire         reg_prog_cmd_valid,  // access cycle
    output wire         reg_prog_cmd_write,
    output wire [  7:0] reg_prog_addr,
    output wire [255:0] reg_prog_wdata,
    input  wire [255:0] prog_rdata,            // macro output, the clock after a read

    // CONTROLLER STATUS AND EVENTS
    input wire        seq_busy,
    input wire [ 2:0] seq_state,
    input wire [ 7:0] seq_phase,
    input wire [23:0] seq_pattern,
    input wire [ 3:0] seq_err_event,
    input wire        seq_cmp_valid,
    input wire        seq_cmp_fail,
    input wire [63:0] misr_signature,
    input wire        seq_run_end,
    input wire        seq_run_complete,

    output wire irq
);

  `include "gd_lb_params.vh"

endmodule
