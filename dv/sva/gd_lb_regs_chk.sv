// Bound assertions of the logic BIST register file.
module gd_lb_regs_chk #(
    parameter integer M = 9
) (
    input wire         clk,
    input wire         rst_n,
    input wire         rst_early_n,
    input wire         ctl_rst_n,
    input wire [  9:0] paddr_word,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [  3:0] pwdata_err,
    input wire         pstrb_low,
    input wire         pready,
    input wire [ 31:0] prdata,
    input wire         pslverr,
    input wire         reg_start,
    input wire         reg_abort,
    input wire         reg_prog_cmd_valid,
    input wire         seq_busy,
    input wire [  3:0] seq_err_event,
    input wire         seq_cmp_valid,
    input wire         seq_run_end,
    input wire         seq_run_complete,
    input wire         owned_q,
    input wire         started_q,
    input wire         done_q,
    input wire         pass_q,
    input wire [  3:0] run_err_q,
    input wire [  8:0] phases_run_q,
    input wire [  8:0] fails_q,
    input wire [  7:0] first_fail_q,
    input wire [ 63:0] first_sig_q,
    input wire [ 63:0] last_sig_q,
    input wire [  3:0] err_q,
    input wire [  4:0] irq_status,
    input wire         irq,
    input wire [ 56:0] writable,
    input wire [255:0] stage_q,
    input wire         prog_read_q
);

  `include "gd_lb_params.vh"

  default clocking cb @(posedge clk);
  endclocking

  // TRANSFER DECODE
  wire       access;
  wire       refused;
  wire       write_err;
  wire       record_en;
  wire [3:0] err_event;
  wire [3:0] err_clear;
  wire       results_clear;

  assign access = psel && penable;
  assign refused = access && pslverr;
  assign write_err = access && pwrite && !pslverr && (paddr_word == LB_REG_ERR[11:2]);
  assign record_en = owned_q && rst_early_n;
  assign err_event = record_en ? seq_err_event : 4'd0;
  assign err_clear = (write_err && pstrb_low) ? pwdata_err : 4'd0;
  assign results_clear = !done_q && !pass_q && run_err_q == 4'd0 && phases_run_q == 9'd0 &&
      fails_q == 9'd0 && first_fail_q == 8'd0 && first_sig_q == 64'd0 && last_sig_q == 64'd0;

  // APB RESPONSE
  ap_ready :
  assert property (pready);

  ap_idle_quiet :
  assert property (!access |-> !pslverr && prdata == 32'd0);

  ap_error_data :
  assert property (pslverr |-> prdata == 32'd0);

  ap_reset_refused :
  assert property (access && !rst_n |-> pslverr && prdata == 32'd0);

  // REFUSED TRANSFERS
  ap_refused_no_pulse :
  assert property (refused |-> !reg_start && !reg_abort && !reg_prog_cmd_valid);

  ap_refused_holds :
  assert property (disable iff (!rst_n) refused |=> $stable(writable));

  ap_refused_stage :
  assert property (disable iff (!rst_n) refused && !prog_read_q |=> $stable(stage_q));

  ap_refused_err :
  assert property (disable iff (!rst_n) refused |=> err_q == ($past(err_q) | $past(err_event)));

  // CONTROL PULSES
  ap_start_allowed :
  assert property (reg_start |-> rst_n && ctl_rst_n && !seq_busy && !reg_abort);

  ap_abort_allowed :
  assert property (reg_abort |-> rst_n && ctl_rst_n);

  ap_prog_cmd_allowed :
  assert property (reg_prog_cmd_valid |-> rst_n && ctl_rst_n && !seq_busy);

  // RESULTS
  ap_start_clears :
  assert property (disable iff (!rst_n) reg_start |=> started_q && owned_q && results_clear);

  ap_done_at_end :
  assert property (disable iff (!rst_n) $rose(done_q) |-> $past(seq_run_end && record_en));

  ap_end_sets_done :
  assert property (disable iff (!rst_n) seq_run_end && record_en |=> done_q);

  ap_pass_needs_done :
  assert property (disable iff (!rst_n) pass_q |-> done_q);

  ap_pass_complete :
  assert property (disable iff (!rst_n) $rose(pass_q) |-> $past(seq_run_complete));

  ap_started_sticky :
  assert property (disable iff (!rst_n) started_q |=> started_q);

  ap_unowned_quiet :
  assert property (disable iff (!rst_n) !record_en && !reg_start |=> $stable(
      done_q
  ) && $stable(
      run_err_q
  ) && $stable(
      phases_run_q
  ) && $stable(
      fails_q
  ) && $stable(
      last_sig_q
  ));

  // STICKY ERRORS
  ap_err_update :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) |-> err_q == (($past(
      err_q
  ) & ~$past(
      err_clear
  )) | $past(
      err_event
  )));

  ap_run_err_follows :
  assert property (disable iff (!rst_n) !reg_start |=> (run_err_q & $past(
      err_event
  )) == $past(
      err_event
  ));

  // INTERRUPT
  ap_irq_follows :
  assert property (disable iff (!rst_n) $past(rst_n) |-> irq == $past(|irq_status));

  // COVER POINTS
  c_start :
  cover property (disable iff (!rst_n) reg_start);

  c_abort_running :
  cover property (disable iff (!rst_n) reg_abort && seq_busy);

  c_start_refused_busy :
  cover property (disable iff (!rst_n) refused && pwrite && seq_busy
      && paddr_word == LB_REG_CTRL[11:2]);

  c_transfer_in_reset :
  cover property (access && !rst_n);

  c_prog_read :
  cover property (disable iff (!rst_n) prog_read_q);

  c_compare :
  cover property (disable iff (!rst_n) seq_cmp_valid && record_en);

  c_pass :
  cover property (disable iff (!rst_n) $rose(pass_q));

  c_done_without_pass :
  cover property (disable iff (!rst_n) $rose(done_q) && !pass_q);

  c_first_fail :
  cover property (disable iff (!rst_n) fails_q == 9'd0 ##1 fails_q == 9'd1);

  c_err_meets_clear :
  cover property (disable iff (!rst_n) (err_event & err_clear) != 4'd0);

  c_unowned_end :
  cover property (disable iff (!rst_n) seq_run_end && !owned_q);

  c_irq :
  cover property (disable iff (!rst_n) $rose(irq));

endmodule

bind gd_lb_regs gd_lb_regs_chk #(
    .M(M)
) u_gd_lb_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rst_early_n(rst_early_n),
    .ctl_rst_n(ctl_rst_n),
    .paddr_word(paddr[11:2]),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata_err(pwdata[3:0]),
    .pstrb_low(pstrb[0]),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .reg_start(reg_start),
    .reg_abort(reg_abort),
    .reg_prog_cmd_valid(reg_prog_cmd_valid),
    .seq_busy(seq_busy),
    .seq_err_event(seq_err_event),
    .seq_cmp_valid(seq_cmp_valid),
    .seq_run_end(seq_run_end),
    .seq_run_complete(seq_run_complete),
    .owned_q(owned_q),
    .started_q(started_q),
    .done_q(done_q),
    .pass_q(pass_q),
    .run_err_q(run_err_q),
    .phases_run_q(phases_run_q),
    .fails_q(fails_q),
    .first_fail_q(first_fail_q),
    .first_sig_q(first_sig_q),
    .last_sig_q(last_sig_q),
    .err_q(err_q),
    .irq_status(irq_status),
    .irq(irq),
    .writable({
      cfg_chains_q,
      cfg_length_m1_q,
      cfg_cadence_m1_q,
      cfg_start_addr_q,
      cfg_window_q,
      ctrl_stop_on_fail_q,
      ctrl_done_irq_en_q,
      ctrl_err_irq_en_q,
      prog_addr_q
    }),
    .stage_q(stage_q),
    .prog_read_q(prog_read_q)
);
