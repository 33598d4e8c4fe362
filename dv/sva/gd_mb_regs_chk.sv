// Bound checker of gd_mb_regs: APB responses, refused writes, sticky errors, run records and the power-on run.
module gd_mb_regs_chk #(
    parameter integer NMEM = 4,
    parameter integer ADDR_W = 11,
    parameter integer CONFIG_W = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ctl_rst_n,
    input logic                live_rst_n,
    input logic [        11:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        15:0] pwdata,            // control, error and column fields
    input logic [         1:0] pstrb,
    input logic                pready,
    input logic [        31:0] prdata,
    input logic                pslverr,
    input logic                mb_auto,
    input logic                reg_start,
    input logic                reg_abort,
    input logic [         1:0] reg_mode,
    input logic                reg_fast_row,
    input logic                reg_fresh,
    input logic                reg_builtin,
    input logic [         3:0] reg_bg_mask,
    input logic [    NMEM-1:0] reg_select,
    input logic                reg_run_active,
    input logic [    NMEM-1:0] reg_rep_we,
    input logic                seq_prog_ok,
    input logic                seq_run_end,
    input logic                seq_run_complete,
    input logic [    NMEM-1:0] seq_select,
    input logic [    NMEM-1:0] col_drop,
    input logic [    NMEM-1:0] col_compared,
    input logic [    NMEM-1:0] col_clean,
    input logic                mb_done,
    input logic                mb_pass,
    input logic                irq,
    input logic                run_active,
    input logic                active_q,
    input logic                started_q,
    input logic                done_q,
    input logic                pass_q,
    input logic                aborted_q,
    input logic [    NMEM-1:0] good_q,
    input logic                power_on_q,
    input logic                run_auto_q,
    input logic                start_auto_q,
    input logic                err_program_q,
    input logic [    NMEM-1:0] err_drop_q,
    input logic [         2:0] irq_en_q,
    input logic [         2:0] irq_status,
    input logic [CONFIG_W-1:0] config_regs        // MODE, SELECT and the element table
);

  `include "gd_mb_params.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The resets only disable the properties here, they are not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // Only some bits of the write data have a rule here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] unused_data;
  assign unused_data = pwdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // ADDRESS MAP
  // Decoded from the byte address, independently of the design's block and offset split.
  int unsigned byte_addr;
  int unsigned mem_number;
  int unsigned mem_offset;
  logic in_mem_space;
  logic listed;
  logic present;
  logic locked;
  logic at_ctrl;
  logic at_err;
  logic at_cols;

  always_comb begin
    byte_addr = int'(paddr) & 32'hFFC;
    in_mem_space = byte_addr >= 32'h100 && byte_addr < 32'h300;
    mem_number = (byte_addr - 32'h100) / 32'h40;
    mem_offset = (byte_addr - 32'h100) % 32'h40;
    present = in_mem_space && mem_number < NMEM;
    listed = byte_addr <= 32'h01C || (byte_addr >= 32'h040 && byte_addr <= 32'h07C) ||
        (in_mem_space && (mem_offset <= 32'h18 || mem_offset == 32'h20 || mem_offset == 32'h24));
    locked = byte_addr == 32'h008 || byte_addr == 32'h00C ||
        (byte_addr >= 32'h040 && byte_addr <= 32'h07C) ||
        (present && (mem_offset == 32'h20 || mem_offset == 32'h24));
    at_ctrl = byte_addr == 32'h004;
    at_err = byte_addr == 32'h014;
    at_cols = present && mem_offset == 32'h24;
  end

  // TRANSFERS
  logic access;
  logic write_done;  // a write that completed without error
  logic start_bit;
  logic abort_bit;
  logic auto_ready;
  logic cols_illegal;
  logic program_event;
  logic [NMEM:0] err_now;
  logic [NMEM:0] err_event;
  logic [NMEM:0] err_clear;

  assign access = psel && penable;
  assign write_done = access && pwrite && !pslverr && rst_n;
  assign start_bit = pwdata[0] && pstrb[0];
  assign abort_bit = pwdata[1] && pstrb[0];
  assign auto_ready = power_on_q && mb_auto && rst_n && ctl_rst_n && !run_active;
  assign cols_illegal = (pwdata[7] && pwdata[5:0] > 6'd37) || (pwdata[15] && pwdata[13:8] > 6'd37) ||
      (pwdata[7] && pwdata[15] && pwdata[5:0] == pwdata[13:8]);
  assign program_event = write_done && at_ctrl && start_bit && !seq_prog_ok;
  assign err_now = {err_drop_q, err_program_q};
  assign err_event = {col_drop, program_event};
  assign err_clear = (write_done && at_err) ? {pwdata[8+:NMEM] & {NMEM{pstrb[1]}}, pwdata[0] && pstrb[0]} : '0;

  // RUN TRACKING
  logic drop_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_seen_q <= 1'b0;
    else if (reg_start) drop_seen_q <= 1'b0;
    else if (active_q && col_drop != '0) drop_seen_q <= 1'b1;
  end

  // APB RESPONSE
  a_ready :
  assert property (disable iff (1'b0) pready);

  a_idle_quiet :
  assert property (disable iff (1'b0) !access |-> !pslverr && prdata == 32'd0);

  a_error_reads_zero :
  assert property (disable iff (1'b0) pslverr |-> prdata == 32'd0);

  a_reset_refused :
  assert property (disable iff (1'b0) access && !rst_n |-> pslverr);

  a_unlisted_refused :
  assert property (access && !listed |-> pslverr);

  a_read_served :
  assert property (access && !pwrite && listed |-> !pslverr);

  a_absent_memory :
  assert property (access && in_mem_space && !present && listed |-> !pslverr && prdata == 32'd0);

  a_locked_while_active :
  assert property (access && pwrite && locked && run_active |-> pslverr);

  a_start_refused :
  assert property (access && pwrite && at_ctrl && start_bit &&
                   (abort_bit || run_active || !ctl_rst_n || auto_ready) |-> pslverr);

  a_columns_refused :
  assert property (access && pwrite && at_cols && pstrb[1:0] == 2'b11 && cols_illegal |-> pslverr);

  // REFUSED WRITES
  a_refused_no_write :
  assert property (access && pslverr |-> reg_rep_we == '0);

  a_refused_holds :
  assert property (access && pwrite && pslverr |=> $stable(config_regs) && $stable(irq_en_q));

  a_refused_no_pulse :
  assert property (access && pwrite && pslverr && !auto_ready |=> !reg_start && !reg_abort);

  // STICKY ERRORS
  a_err_update :
  assert property ($past(
      rst_n
  ) |-> err_now == (($past(
      err_now
  ) & ~$past(
      err_clear
  )) | $past(
      err_event
  )));

  // INTERRUPT
  a_irq_status :
  assert property (irq_status == {irq_en_q[2] && err_drop_q != '0, irq_en_q[1] && err_program_q,
                                  irq_en_q[0] && done_q});

  a_irq_follows :
  assert property ($past(rst_n) |-> irq == $past(irq_status != 3'd0));

  // START AND ABORT
  a_start_pulse :
  assert property (reg_start |=> !reg_start);

  a_soft_start :
  assert property ($past(
      rst_n
  ) && reg_start && !start_auto_q |-> $past(
      write_done && at_ctrl && start_bit && seq_prog_ok && ctl_rst_n && !run_active
  ));

  a_start_clears :
  assert property (reg_start |-> started_q && active_q && run_active && !done_q && !pass_q &&
                   !aborted_q && good_q == '0 && !mb_done && !mb_pass);

  a_abort_pulse :
  assert property ($past(
      rst_n
  ) |-> reg_abort == $past(
      write_done && at_ctrl && abort_bit && !start_bit && run_active
  ));

  a_run_active_flag :
  assert property (reg_run_active == active_q);

  // CONFIGURATION STABLE DURING A RUN
  a_config_stable :
  assert property ($past(rst_n) && run_active && $past(run_active) |-> $stable(config_regs));

  // RUN RECORD
  a_done_cause :
  assert property ($past(
      rst_n
  ) && $rose(
      done_q
  ) |-> $past(
      active_q && (seq_run_end || !ctl_rst_n)
  ));

  a_end_recorded :
  assert property (active_q && seq_run_end |=> done_q && !active_q && aborted_q == !$past(
      seq_run_complete
  ));

  a_reset_recorded :
  assert property (active_q && !ctl_rst_n |=> done_q && aborted_q && !pass_q && !active_q);

  a_pass_needs_done :
  assert property (pass_q |-> done_q);

  a_pass_verdict :
  assert property ($past(
      rst_n
  ) && $rose(
      pass_q
  ) |-> $past(
      seq_run_complete && ((col_compared & col_clean) | ~seq_select) == '1 && !drop_seen_q &&
      col_drop == '0
  ));

  a_good_recorded :
  assert property (active_q && seq_run_end |=> good_q == $past(
      {NMEM{seq_run_complete}} & col_compared & col_clean
  ));

  a_pins :
  assert property (mb_done == done_q && mb_pass == (done_q && pass_q));

  // POWER-ON RUN
  // Only the reset of both domains sets the flag, and either reset alone keeps it.
  a_power_on_set_by_both_resets :
  assert property (disable iff (!live_rst_n) !$rose(power_on_q));

  a_power_on_cleared :
  assert property (disable iff (!live_rst_n) $fell(
      power_on_q
  ) |-> $past(
      rst_n && active_q && run_auto_q &&
      ((seq_run_end && seq_run_complete) || (write_done && at_ctrl && abort_bit && !start_bit))
  ));

  a_auto_start_rule :
  assert property ($past(rst_n) && reg_start && start_auto_q |-> $past(auto_ready));

  a_auto_start_taken :
  assert property (auto_ready |=> reg_start && start_auto_q);

  a_auto_config :
  assert property (start_auto_q |-> reg_mode == MB_MODE_REPAIR && reg_builtin && reg_fresh &&
                   !reg_fast_row && reg_bg_mask == '1 && reg_select == '1);

  a_auto_flag :
  assert property (reg_start |-> run_auto_q == start_auto_q);

  // COVER POINTS
  c_program_error :
  cover property (program_event);

  c_err_meets_clear :
  cover property ((err_event & err_clear) != '0);

  c_locked_write :
  cover property (access && pwrite && locked && run_active);

  c_columns_refused :
  cover property (access && pwrite && at_cols && pslverr && !run_active);

  c_auto_start :
  cover property (reg_start && start_auto_q);

  c_reset_abort :
  cover property (active_q && !ctl_rst_n);

  c_pass :
  cover property ($rose(pass_q));

  c_irq :
  cover property ($rose(irq));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_mb_regs gd_mb_regs_chk #(
    .NMEM    (NMEM),
    .ADDR_W  (ADDR_W),
    .CONFIG_W(MB_MODE_W + 3 + MB_BGS + NMEM + TABLE_W)
) u_gd_mb_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_rst_n       (ctl_rst_n),
    .live_rst_n      (live_rst_n),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata[15:0]),
    .pstrb           (pstrb[1:0]),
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
    .reg_run_active  (reg_run_active),
    .reg_rep_we      (reg_rep_we),
    .seq_prog_ok     (seq_prog_ok),
    .seq_run_end     (seq_run_end),
    .seq_run_complete(seq_run_complete),
    .seq_select      (seq_select),
    .col_drop        (col_drop),
    .col_compared    (col_compared),
    .col_clean       (col_clean),
    .mb_done         (mb_done),
    .mb_pass         (mb_pass),
    .irq             (irq),
    .run_active      (run_active),
    .active_q        (active_q),
    .started_q       (started_q),
    .done_q          (done_q),
    .pass_q          (pass_q),
    .aborted_q       (aborted_q),
    .good_q          (good_q),
    .power_on_q      (power_on_q),
    .run_auto_q      (run_auto_q),
    .start_auto_q    (start_auto_q),
    .err_program_q   (err_program_q),
    .err_drop_q      (err_drop_q),
    .irq_en_q        (irq_en_q),
    .irq_status      (irq_status),
    .config_regs     ({mode_q, fast_row_q, fresh_q, builtin_q, bg_mask_q, select_q, table_word})
);
