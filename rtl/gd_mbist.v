// Memory BIST and repair engine top: registers, sequencer, test bus and one repairable line buffer per memory.
module gd_mbist #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    // FUNCTIONAL PORTS
    input  wire [       NMEM-1:0] fn_en,
    input  wire [       NMEM-1:0] fn_we,
    input  wire [NMEM*ADDR_W-1:0] fn_addr,
    input  wire [    NMEM*36-1:0] fn_wdata,
    output wire [    NMEM*36-1:0] fn_rdata,

    // SAFETY MANAGER
    input  wire            mb_auto,
    output wire [NMEM-1:0] mb_busy,
    output wire            mb_done,
    output wire            mb_pass,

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

  `include "gd_mb_params.vh"

  localparam integer TABLE_W = MB_ELEMS * MB_ELEM_W;
  localparam integer TAG_W = 1 + MB_BG_W + MB_ELEM_IDX_W + MB_OP_IDX_W;

  // RESETS
  wire ctl_rst_n;
  wire reg_rst_n;
  wire live_rst_n;
  wire live_rst_in_n;

  assign live_rst_in_n = rst_n | presetn;

  gd_rst_sync u_ctl_rst (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_early_n(),
      .rst_out_n  (ctl_rst_n)
  );

  gd_rst_sync u_reg_rst (
      .clk        (clk),
      .rst_in_n   (presetn),
      .rst_early_n(),
      .rst_out_n  (reg_rst_n)
  );

  // Only a reset of both domains clears the live repair sets.
  gd_rst_sync u_live_rst (
      .clk        (clk),
      .rst_in_n   (live_rst_in_n),
      .rst_early_n(),
      .rst_out_n  (live_rst_n)
  );

  // REGISTER OUTPUTS
  wire                 reg_start;
  wire                 reg_abort;
  wire                 reg_abort_req;
  wire [MB_MODE_W-1:0] reg_mode;
  wire                 reg_fast_row;
  wire                 reg_fresh;
  wire                 reg_builtin;
  wire [   MB_BGS-1:0] reg_bg_mask;
  wire [     NMEM-1:0] reg_select;
  wire [  TABLE_W-1:0] reg_table;
  wire                 reg_run_active;
  wire [     NMEM-1:0] reg_rep_we;
  wire [ MB_REP_W-1:0] reg_rep_wdata;

  // A register reset aborts a run as a software abort does.
  assign reg_abort_req = reg_abort | ~reg_rst_n;

  // SEQUENCER
  wire                       seq_prog_ok;
  wire                       seq_busy;
  wire [           NMEM-1:0] seq_owned;
  wire [           NMEM-1:0] seq_select;
  wire                       seq_verify;
  wire                       seq_run_end;
  wire                       seq_run_complete;
  wire                       seq_op_valid;
  wire                       seq_op_write;
  wire                       seq_op_invert;
  wire [         ADDR_W-1:0] seq_op_index;
  wire                       seq_op_down;
  wire                       seq_fast_row;
  wire [        MB_BG_W-1:0] seq_bg;
  wire                       seq_raw;
  wire [  MB_ELEM_IDX_W-1:0] seq_elem;
  wire [    MB_OP_IDX_W-1:0] seq_op_num;
  wire                       seq_clear;
  wire                       seq_pass_start;
  wire                       seq_bira_init;
  wire                       seq_fresh;
  wire                       seq_stage_load;
  wire                       seq_use_staged;
  wire                       seq_commit;

  // TEST BUS
  wire                       pat_valid;
  wire                       pat_write;
  wire [         ADDR_W-1:0] pat_addr;
  wire [      MB_PHYS_W-1:0] pat_data;
  wire                       pat_raw;
  wire [          TAG_W-1:0] pat_tag;

  // PER-MEMORY RESULTS
  wire [           NMEM-1:0] col_drop;
  wire [           NMEM-1:0] col_compared;
  wire [           NMEM-1:0] col_clean;
  wire [NMEM*MB_COUNT_W-1:0] col_fails_raw;
  wire [NMEM*MB_COUNT_W-1:0] col_fails_verify;
  wire [           NMEM-1:0] col_first_valid;
  wire [NMEM*MB_FIRST_W-1:0] col_first;
  wire [  NMEM*MB_REP_W-1:0] rep_live;
  wire [  NMEM*MB_REP_W-1:0] rep_solution;
  wire [  NMEM*MB_OUT_W-1:0] rep_outcome;

  // REGISTERS
  gd_mb_regs #(
      .NMEM  (NMEM),
      .ADDR_W(ADDR_W)
  ) u_regs (
      .clk             (clk),
      .rst_n           (reg_rst_n),
      .ctl_rst_n       (ctl_rst_n),
      .live_rst_n      (live_rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .mb_auto         (mb_auto),
      .reg_start       (reg_start),
      .reg_abort       (reg_abort),
      .reg_mode        (reg_mode),
      .reg_fast_row    (reg_fast_row),
      .reg_fresh       (reg_fresh),
      .reg_builtin     (reg_builtin),
      .reg_bg_mask     (reg_bg_mask),
      .reg_select      (reg_select),
      .reg_table       (reg_table),
      .reg_run_active  (reg_run_active),
      .reg_rep_we      (reg_rep_we),
      .reg_rep_wdata   (reg_rep_wdata),
      .seq_prog_ok     (seq_prog_ok),
      .seq_busy        (seq_busy),
      .seq_verify      (seq_verify),
      .seq_run_end     (seq_run_end),
      .seq_run_complete(seq_run_complete),
      .seq_select      (seq_select),
      .col_drop        (col_drop),
      .col_compared    (col_compared),
      .col_clean       (col_clean),
      .col_fails_raw   (col_fails_raw),
      .col_fails_verify(col_fails_verify),
      .col_first_valid (col_first_valid),
      .col_first       (col_first),
      .rep_live        (rep_live),
      .rep_solution    (rep_solution),
      .rep_outcome     (rep_outcome),
      .mb_done         (mb_done),
      .mb_pass         (mb_pass),
      .irq             (irq)
  );

  // SEQUENCER
  gd_mb_seq #(
      .NMEM  (NMEM),
      .ADDR_W(ADDR_W)
  ) u_seq (
      .clk             (clk),
      .rst_n           (ctl_rst_n),
      .reg_start       (reg_start),
      .reg_abort_req   (reg_abort_req),
      .reg_mode        (reg_mode),
      .reg_fast_row    (reg_fast_row),
      .reg_fresh       (reg_fresh),
      .reg_builtin     (reg_builtin),
      .reg_bg_mask     (reg_bg_mask),
      .reg_select      (reg_select),
      .reg_table       (reg_table),
      .seq_prog_ok     (seq_prog_ok),
      .seq_busy        (seq_busy),
      .seq_owned       (seq_owned),
      .seq_select      (seq_select),
      .seq_verify      (seq_verify),
      .seq_run_end     (seq_run_end),
      .seq_run_complete(seq_run_complete),
      .seq_op_valid    (seq_op_valid),
      .seq_op_write    (seq_op_write),
      .seq_op_invert   (seq_op_invert),
      .seq_op_index    (seq_op_index),
      .seq_op_down     (seq_op_down),
      .seq_fast_row    (seq_fast_row),
      .seq_bg          (seq_bg),
      .seq_raw         (seq_raw),
      .seq_elem        (seq_elem),
      .seq_op_num      (seq_op_num),
      .seq_clear       (seq_clear),
      .seq_pass_start  (seq_pass_start),
      .seq_bira_init   (seq_bira_init),
      .seq_fresh       (seq_fresh),
      .seq_stage_load  (seq_stage_load),
      .seq_use_staged  (seq_use_staged),
      .seq_commit      (seq_commit)
  );

  assign mb_busy = seq_owned;

  // ADDRESS AND DATA
  gd_mb_pattern #(
      .ADDR_W(ADDR_W)
  ) u_pattern (
      .clk          (clk),
      .rst_n        (ctl_rst_n),
      .seq_op_valid (seq_op_valid),
      .seq_op_write (seq_op_write),
      .seq_op_invert(seq_op_invert),
      .seq_op_index (seq_op_index),
      .seq_op_down  (seq_op_down),
      .seq_fast_row (seq_fast_row),
      .seq_bg       (seq_bg),
      .seq_raw      (seq_raw),
      .seq_elem     (seq_elem),
      .seq_op_num   (seq_op_num),
      .pat_valid    (pat_valid),
      .pat_write    (pat_write),
      .pat_addr     (pat_addr),
      .pat_data     (pat_data),
      .pat_raw      (pat_raw),
      .pat_tag      (pat_tag)
  );

  // LINE BUFFERS
  genvar k;
  generate
    for (k = 0; k < NMEM; k = k + 1) begin : g_mem
      wire                 ram_en;
      wire                 ram_we;
      wire [   ADDR_W-1:0] ram_addr;
      wire [MB_PHYS_W-1:0] ram_wdata;
      wire                 ram_raw;
      wire [MB_PHYS_W-1:0] ram_rdata;
      wire                 fail_valid;
      wire                 fail_raw;
      wire [ MB_ROW_W-1:0] fail_row;
      wire [MB_PHYS_W-1:0] fail_bits;
      wire                 bira_any_fail;
      wire                 bira_ok;
      wire [ MB_REP_W-1:0] bira_solution;
      wire [ MB_REP_W-1:0] rep_use;

      gd_mb_collar #(
          .ADDR_W(ADDR_W)
      ) u_collar (
          .clk             (clk),
          .rst_n           (ctl_rst_n),
          .res_rst_n       (reg_rst_n),
          .owned           (seq_owned[k]),
          .pat_valid       (pat_valid),
          .pat_write       (pat_write),
          .pat_addr        (pat_addr),
          .pat_data        (pat_data),
          .pat_raw         (pat_raw),
          .pat_tag         (pat_tag),
          .fn_en           (fn_en[k]),
          .fn_we           (fn_we[k]),
          .fn_addr         (fn_addr[k*ADDR_W+:ADDR_W]),
          .fn_wdata        (fn_wdata[k*MB_DATA_W+:MB_DATA_W]),
          .fn_rdata        (fn_rdata[k*MB_DATA_W+:MB_DATA_W]),
          .ram_en          (ram_en),
          .ram_we          (ram_we),
          .ram_addr        (ram_addr),
          .ram_wdata       (ram_wdata),
          .ram_raw         (ram_raw),
          .ram_rdata       (ram_rdata),
          .seq_clear       (seq_clear),
          .seq_pass_start  (seq_pass_start),
          .reg_run_active  (reg_run_active),
          .col_fail_valid  (fail_valid),
          .col_fail_raw    (fail_raw),
          .col_fail_row    (fail_row),
          .col_fail_bits   (fail_bits),
          .col_drop        (col_drop[k]),
          .col_compared    (col_compared[k]),
          .col_clean       (col_clean[k]),
          .col_fails_raw   (col_fails_raw[k*MB_COUNT_W+:MB_COUNT_W]),
          .col_fails_verify(col_fails_verify[k*MB_COUNT_W+:MB_COUNT_W]),
          .col_first_valid (col_first_valid[k]),
          .col_first       (col_first[k*MB_FIRST_W+:MB_FIRST_W])
      );

      gd_mb_ram #(
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk      (clk),
          .rst_n    (ctl_rst_n),
          .ram_en   (ram_en),
          .ram_we   (ram_we),
          .ram_addr (ram_addr),
          .ram_wdata(ram_wdata),
          .ram_raw  (ram_raw),
          .rep_use  (rep_use),
          .ram_rdata(ram_rdata)
      );

      gd_mb_bira #(
          .ADDR_W(ADDR_W)
      ) u_bira (
          .clk           (clk),
          .rst_n         (ctl_rst_n),
          .seq_bira_init (seq_bira_init),
          .seq_fresh     (seq_fresh),
          .rep_live      (rep_live[k*MB_REP_W+:MB_REP_W]),
          .col_fail_valid(fail_valid),
          .col_fail_raw  (fail_raw),
          .col_fail_row  (fail_row),
          .col_fail_bits (fail_bits),
          .bira_any_fail (bira_any_fail),
          .bira_ok       (bira_ok),
          .bira_solution (bira_solution)
      );

      gd_mb_repair #(
          .ADDR_W(ADDR_W)
      ) u_repair (
          .clk           (clk),
          .rst_n         (reg_rst_n),
          .live_rst_n    (live_rst_n),
          .selected      (seq_select[k]),
          .seq_clear     (seq_clear),
          .seq_stage_load(seq_stage_load),
          .seq_use_staged(seq_use_staged),
          .seq_commit    (seq_commit),
          .bira_any_fail (bira_any_fail),
          .bira_ok       (bira_ok),
          .bira_solution (bira_solution),
          .reg_rep_we    (reg_rep_we[k]),
          .reg_rep_wdata (reg_rep_wdata),
          .rep_live      (rep_live[k*MB_REP_W+:MB_REP_W]),
          .rep_solution  (rep_solution[k*MB_REP_W+:MB_REP_W]),
          .rep_outcome   (rep_outcome[k*MB_OUT_W+:MB_OUT_W]),
          .rep_use       (rep_use)
      );
    end
  endgenerate

endmodule
