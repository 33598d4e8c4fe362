// Phase, pattern and shift sequencer of the logic BIST controller, with capture handshake and chain ownership.
module gd_lb_seq #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,     // controller domain
    input wire hs_rst_n,  // both resets together
    input wire reg_rst_n, // register domain, seen as an abort

    // CONFIGURATION AND CONTROL
    input wire [ 8:0] reg_chains,
    input wire [12:0] reg_length_m1,
    input wire [ 2:0] reg_cadence_m1,
    input wire [ 9:0] reg_window,
    input wire [ 7:0] reg_start_addr,
    input wire        reg_stop_on_fail,
    input wire        reg_start,
    input wire        reg_abort,

    // RUN CONFIGURATION
    output wire [(1<<M)-2:0] seq_active,
    output wire [       7:0] seq_start_addr,

    // FETCH
    output wire        seq_fetch_first,
    output wire        seq_fetch_next,
    input  wire        prog_fetch_done,
    input  wire        prog_fetch_error,
    input  wire        prog_phase_last,
    input  wire [23:0] prog_count_m1,

    // CHAIN INPUTS AND UNLOAD
    output wire        seq_shift,
    output wire        seq_flush,
    output wire        seq_unload,
    output wire [12:0] seq_unload_cycle,
    output wire        seq_misr_clear,
    input  wire        misr_equal,

    // CAPTURE HANDSHAKE
    output wire hs_start,
    input  wire hs_busy,
    input  wire hs_done,

    // OWNERSHIP
    output wire lb_chain_sel,
    output wire lb_req_sel,

    // STATUS AND EVENTS
    output wire        seq_busy,
    output wire [ 2:0] seq_state,
    output wire [ 7:0] seq_phase,
    output wire [23:0] seq_pattern,
    output wire [ 3:0] seq_err_event,
    output wire        seq_cmp_valid,
    output wire        seq_cmp_fail,
    output wire        seq_run_end,
    output wire        seq_run_complete
);

  `include "gd_lb_params.vh"

endmodule
