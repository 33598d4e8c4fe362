// Bound assertions of the at-speed pulse generator of one domain.
module gd_occ_pulse_chk (
    input logic       dom_clk,
    input logic       rst_n,
    input logic       dom_rst_early_n,
    input logic       dom_rst_n,
    input logic       fire_sync,
    input logic [3:0] cond,
    input logic [3:0] slot_q,
    input logic       tail_q,
    input logic       burst_start,
    input logic       fast_en,
    input logic       done,
    input logic       closed,
    input logic [1:0] arm_q
);

  localparam [1:0] ARM_SET = 2'd2;

  default clocking cb @(posedge dom_clk);
  endclocking

  // The synchronized reset only disables the properties here, and the raw reset marks a reset
  // that the synchronizer missed, as the generator itself does.
  /* verilator lint_off SYNCASYNCNET */

  default disable iff (!dom_rst_n);

  // BURST ARMING
  // A fire rise arms one burst, and the start of that burst disarms it.
  logic fire_prev_q;
  logic armed_q;
  logic fire_rise;

  assign fire_rise = fire_sync && !fire_prev_q;

  always_ff @(posedge dom_clk or negedge dom_rst_n) begin
    if (!dom_rst_n) begin
      fire_prev_q <= 1'b0;
      armed_q     <= 1'b0;
    end else begin
      fire_prev_q <= fire_sync;
      if (burst_start) armed_q <= 1'b0;
      else if (fire_rise) armed_q <= 1'b1;
    end
  end

  // SLOTS
  a_slot_onehot :
  assert property ($onehot0({slot_q, tail_q}));

  a_slot_walk :
  assert property (slot_q[2:0] != 3'b000 |=> slot_q == {$past(slot_q[2:0]), 1'b0});

  a_start_fills_slot_0 :
  assert property (burst_start |=> slot_q == 4'b0001);

  a_tail_after_last_slot :
  assert property (slot_q[3] |=> tail_q);

  // ENABLE
  a_enable_in_set_slot :
  assert property (fast_en |-> |(slot_q & $past(cond)));

  a_enable_for_every_set_slot :
  assert property (|(slot_q & $past(cond)) |-> fast_en);

  // START
  a_start_needs_fire :
  assert property (burst_start |-> fire_sync && !done && slot_q == 4'b0000 && !tail_q);

  a_one_burst_per_fire :
  assert property (burst_start |-> armed_q || fire_rise);

  // DONE
  a_done_rises_after_burst :
  assert property (!done ##1 done |-> $past(tail_q));

  a_done_idle :
  assert property (done |-> slot_q == 4'b0000 && !fast_en);

  a_done_falls_on_fire_low :
  assert property (done && !fire_sync |=> !done);

  // CLOSED
  a_closed_idle :
  assert property (closed |-> slot_q == 4'b0000 && !fast_en);

  a_closed_after_low_phase :
  assert property (!closed ##1 closed |-> !$past(fast_en));

  a_closed_falls_on_start :
  assert property (burst_start |=> !closed);

  // The generator starts the burst at the edge that first sees fire, so closed is still high in
  // that cycle. Every later edge that sees fire high with done low leaves closed low.
  logic fire_pending_q;

  always_ff @(posedge dom_clk or negedge dom_rst_n) begin
    if (!dom_rst_n) fire_pending_q <= 1'b0;
    else fire_pending_q <= fire_sync && !done;
  end

  a_closed_low_in_burst :
  assert property (|slot_q || tail_q |-> !closed);

  a_closed_low_on_fire :
  assert property (fire_pending_q |-> !closed || done);

  a_closed_needs_arm :
  assert property (closed |-> arm_q == ARM_SET);

  // ARMING AFTER A MISSED RESET
  logic reset_missed_q;
  logic armed_prev_q;

  always_ff @(posedge dom_clk or negedge rst_n) begin
    if (!rst_n) reset_missed_q <= 1'b1;
    else if (!dom_rst_early_n || !dom_rst_n) reset_missed_q <= 1'b0;
  end

  always_ff @(posedge dom_clk or negedge dom_rst_n) begin
    if (!dom_rst_n) armed_prev_q <= 1'b1;
    else armed_prev_q <= arm_q == ARM_SET;
  end

  c_armed_after_missed_reset :
  cover property (reset_missed_q && !armed_prev_q && arm_q == ARM_SET);

  c_burst :
  cover property (burst_start ##1 fast_en);

  c_done :
  cover property (done && closed);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_occ_pulse gd_occ_pulse_chk u_pulse_chk (
    .dom_clk        (dom_clk),
    .rst_n          (rst_n),
    .dom_rst_early_n(dom_rst_early_n),
    .dom_rst_n      (dom_rst_n),
    .fire_sync      (fire_sync),
    .cond           (cond),
    .slot_q         (slot_q),
    .tail_q         (tail_q),
    .burst_start    (burst_start),
    .fast_en        (fast_en_q),
    .done           (done_q),
    .closed         (closed_q),
    .arm_q          (arm_q)
);
