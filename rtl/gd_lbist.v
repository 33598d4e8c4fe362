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

  localparam integer CELLS_W = LB_CELLS * LB_CELL_W;

  // RESETS
  wire ctl_rst_n;
  wire reg_rst_n;
  wire reg_rst_early_n;
  wire hs_rst_n;
  wire hs_rst_in_n;

  assign hs_rst_in_n = rst_n | presetn;

  gd_rst_sync u_ctl_rst (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_early_n(),
      .rst_out_n  (ctl_rst_n)
  );

  gd_rst_sync u_reg_rst (
      .clk        (clk),
      .rst_in_n   (presetn),
      .rst_early_n(reg_rst_early_n),
      .rst_out_n  (reg_rst_n)
  );

  // Only a reset of both domains clears the capture handshake.
  gd_rst_sync u_hs_rst (
      .clk        (clk),
      .rst_in_n   (hs_rst_in_n),
      .rst_early_n(),
      .rst_out_n  (hs_rst_n)
  );

  // REGISTER OUTPUTS
  wire [        LB_CHAIN_W-1:0] reg_chains;
  wire [          LB_LEN_W-1:0] reg_length_m1;
  wire [          LB_CAD_W-1:0] reg_cadence_m1;
  wire [          LB_WIN_W-1:0] reg_window;
  wire [         LB_ADDR_W-1:0] reg_start_addr;
  wire                          reg_stop_on_fail;
  wire                          reg_start;
  wire                          reg_abort;
  wire                          reg_prog_cmd_valid;
  wire                          reg_prog_cmd_write;
  wire [         LB_ADDR_W-1:0] reg_prog_addr;
  wire [         LB_WORD_W-1:0] reg_prog_wdata;

  // PROGRAM AND PHASE REGISTERS
  wire [         LB_WORD_W-1:0] prog_rdata;
  wire                          prog_fetch_done;
  wire                          prog_fetch_error;
  wire                          prog_phase_last;
  wire [        LB_COUNT_W-1:0] prog_count_m1;
  wire                          prog_seed_load;
  wire [          LB_SIG_W-1:0] prog_seed;
  wire [          LB_SIG_W-1:0] prog_golden;
  wire [LB_WEIGHT_W*LB_NCH-1:0] prog_weights;
  wire [            LB_NCH-1:0] prog_mask;
  wire [           CELLS_W-1:0] prog_cells;

  // SEQUENCER
  wire [            LB_NCH-1:0] seq_active;
  wire [         LB_ADDR_W-1:0] seq_start_addr;
  wire                          seq_fetch_first;
  wire                          seq_fetch_next;
  wire                          seq_abort_pending;
  wire                          seq_shift;
  wire                          seq_flush;
  wire                          seq_unload;
  wire [          LB_LEN_W-1:0] seq_unload_cycle;
  wire                          seq_misr_clear;
  wire                          seq_busy;
  wire [        LB_STATE_W-1:0] seq_state;
  wire [        LB_PHASE_W-1:0] seq_phase;
  wire [        LB_COUNT_W-1:0] seq_pattern;
  wire [          LB_ERR_W-1:0] seq_err_event;
  wire                          seq_cmp_valid;
  wire                          seq_cmp_fail;
  wire                          seq_run_end;
  wire                          seq_run_complete;

  // CAPTURE HANDSHAKE
  wire                          hs_start;
  wire                          hs_busy;
  wire                          hs_done;

  // MASK AND SIGNATURE
  wire [            LB_NCH-1:0] xm_bits;
  wire                          xm_valid;
  wire [          LB_SIG_W-1:0] misr_signature;
  wire                          misr_equal;

  // REGISTERS
  gd_lb_regs #(
      .M(M)
  ) u_regs (
      .clk               (clk),
      .rst_n             (reg_rst_n),
      .rst_early_n       (reg_rst_early_n),
      .ctl_rst_n         (ctl_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .reg_chains        (reg_chains),
      .reg_length_m1     (reg_length_m1),
      .reg_cadence_m1    (reg_cadence_m1),
      .reg_window        (reg_window),
      .reg_start_addr    (reg_start_addr),
      .reg_stop_on_fail  (reg_stop_on_fail),
      .reg_start         (reg_start),
      .reg_abort         (reg_abort),
      .reg_prog_cmd_valid(reg_prog_cmd_valid),
      .reg_prog_cmd_write(reg_prog_cmd_write),
      .reg_prog_addr     (reg_prog_addr),
      .reg_prog_wdata    (reg_prog_wdata),
      .prog_rdata        (prog_rdata),
      .seq_busy          (seq_busy),
      .lb_req_sel        (lb_req_sel),
      .seq_state         (seq_state),
      .seq_phase         (seq_phase),
      .seq_pattern       (seq_pattern),
      .seq_err_event     (seq_err_event),
      .seq_cmp_valid     (seq_cmp_valid),
      .seq_cmp_fail      (seq_cmp_fail),
      .misr_signature    (misr_signature),
      .seq_run_end       (seq_run_end),
      .seq_run_complete  (seq_run_complete),
      .irq               (irq)
  );

  // PROGRAM MEMORY AND FETCH
  gd_lb_prog #(
      .M(M)
  ) u_prog (
      .clk               (clk),
      .rst_n             (ctl_rst_n),
      .reg_prog_cmd_valid(reg_prog_cmd_valid),
      .reg_prog_cmd_write(reg_prog_cmd_write),
      .reg_prog_addr     (reg_prog_addr),
      .reg_prog_wdata    (reg_prog_wdata),
      .prog_rdata        (prog_rdata),
      .reg_start         (reg_start),
      .seq_start_addr    (seq_start_addr),
      .seq_fetch_first   (seq_fetch_first),
      .seq_fetch_next    (seq_fetch_next),
      .seq_abort_pending (seq_abort_pending),
      .prog_fetch_done   (prog_fetch_done),
      .prog_fetch_error  (prog_fetch_error),
      .prog_phase_last   (prog_phase_last),
      .prog_count_m1     (prog_count_m1),
      .prog_seed_load    (prog_seed_load),
      .prog_seed         (prog_seed),
      .prog_golden       (prog_golden),
      .prog_weights      (prog_weights),
      .prog_mask         (prog_mask),
      .prog_cells        (prog_cells)
  );

  // SEQUENCER
  gd_lb_seq #(
      .M(M)
  ) u_seq (
      .clk              (clk),
      .rst_n            (ctl_rst_n),
      .hs_rst_n         (hs_rst_n),
      .reg_rst_n        (reg_rst_n),
      .reg_chains       (reg_chains),
      .reg_length_m1    (reg_length_m1),
      .reg_cadence_m1   (reg_cadence_m1),
      .reg_window       (reg_window),
      .reg_start_addr   (reg_start_addr),
      .reg_stop_on_fail (reg_stop_on_fail),
      .reg_start        (reg_start),
      .reg_abort        (reg_abort),
      .seq_active       (seq_active),
      .seq_start_addr   (seq_start_addr),
      .seq_fetch_first  (seq_fetch_first),
      .seq_fetch_next   (seq_fetch_next),
      .seq_abort_pending(seq_abort_pending),
      .prog_fetch_done  (prog_fetch_done),
      .prog_fetch_error (prog_fetch_error),
      .prog_phase_last  (prog_phase_last),
      .prog_count_m1    (prog_count_m1),
      .seq_shift        (seq_shift),
      .seq_flush        (seq_flush),
      .seq_unload       (seq_unload),
      .seq_unload_cycle (seq_unload_cycle),
      .seq_misr_clear   (seq_misr_clear),
      .misr_equal       (misr_equal),
      .hs_start         (hs_start),
      .hs_busy          (hs_busy),
      .hs_done          (hs_done),
      .lb_chain_sel     (lb_chain_sel),
      .lb_req_sel       (lb_req_sel),
      .seq_busy         (seq_busy),
      .seq_state        (seq_state),
      .seq_phase        (seq_phase),
      .seq_pattern      (seq_pattern),
      .seq_err_event    (seq_err_event),
      .seq_cmp_valid    (seq_cmp_valid),
      .seq_cmp_fail     (seq_cmp_fail),
      .seq_run_end      (seq_run_end),
      .seq_run_complete (seq_run_complete)
  );

  // CAPTURE HANDSHAKE
  gd_capture_hs u_capture_hs (
      .clk            (clk),
      .rst_n          (hs_rst_n),
      .hs_start       (hs_start),
      .hs_busy        (hs_busy),
      .hs_done        (hs_done),
      .occ_capture_req(lb_capture_req),
      .occ_capture_ack(lb_capture_ack)
  );

  // PRPG AND CHAIN INPUTS
  gd_lb_prpg #(
      .M(M)
  ) u_prpg (
      .clk           (clk),
      .rst_n         (ctl_rst_n),
      .seq_active    (seq_active),
      .prog_seed     (prog_seed),
      .prog_weights  (prog_weights),
      .prog_seed_load(prog_seed_load),
      .seq_shift     (seq_shift),
      .seq_flush     (seq_flush),
      .lb_scan_in    (lb_scan_in),
      .lb_shift_en   (lb_shift_en)
  );

  // UNLOAD MASK
  gd_lb_xmask #(
      .M(M)
  ) u_xmask (
      .clk             (clk),
      .rst_n           (ctl_rst_n),
      .seq_active      (seq_active),
      .prog_mask       (prog_mask),
      .prog_cells      (prog_cells),
      .seq_unload      (seq_unload),
      .seq_unload_cycle(seq_unload_cycle),
      .lb_scan_out     (lb_scan_out),
      .xm_bits         (xm_bits),
      .xm_valid        (xm_valid)
  );

  // COMPACTOR AND MISR
  gd_lb_misr #(
      .M(M)
  ) u_misr (
      .clk           (clk),
      .rst_n         (ctl_rst_n),
      .xm_bits       (xm_bits),
      .xm_valid      (xm_valid),
      .seq_misr_clear(seq_misr_clear),
      .prog_golden   (prog_golden),
      .misr_signature(misr_signature),
      .misr_equal    (misr_equal)
  );

endmodule
