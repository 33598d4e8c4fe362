// Bound assertions of the capture sequencer of the clock controller.
module gd_occ_seq_chk #(
    parameter integer NDOM = 4,
    parameter integer STATE_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rst_early_n,
    input logic               occ_capture_req,
    input logic               occ_capture_ack,
    input logic               chain_shift_en,
    input logic               cond_shift,
    input logic               mode_q,
    input logic               cut_q,
    input logic               shift_open_q,
    input logic               test_mode,
    input logic [STATE_W-1:0] state_q,
    input logic               in_shift,
    input logic               in_pre,
    input logic               in_burst,
    input logic               in_post,
    input logic               in_ack,
    input logic               start,
    input logic               withdrawn_q,
    input logic               stagger_q,
    input logic [        7:0] limit_q,
    input logic [   NDOM-1:0] fire,
    input logic [   NDOM-1:0] done_seen,
    input logic [ 4*NDOM-1:0] cap_cond,
    input logic [   NDOM-1:0] slow_en,
    input logic [   NDOM-1:0] slot_q,
    input logic [   NDOM-1:0] dom_scan_en,
    input logic [   NDOM-1:0] scan_q,
    input logic [   NDOM-1:0] join_q,
    input logic [   NDOM-1:0] service_q,
    input logic [   NDOM-1:0] held_q,
    input logic [   NDOM-1:0] part_q,
    input logic [   NDOM-1:0] slow_q,
    input logic [ 8*NDOM-1:0] watch_q,
    input logic [   NDOM-1:0] ev_lost,
    input logic               ev_mission,
    input logic               ev_withdrawn,
    input logic               ev_shift,
    input logic               ev_ack,
    input logic               ev_start
);

  `include "gd_occ_params.vh"

  logic in_capture;

  assign in_capture = in_pre || in_burst || in_post;

  default clocking cb @(posedge clk);
  endclocking

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  default disable iff (!rst_n);

  // LEGAL STATES
  a_state_onehot :
  assert property ($onehot(state_q));

  a_ack_state :
  assert property (occ_capture_ack == in_ack);

  // HANDSHAKE
  a_ack_rises_on_req :
  assert property ($rose(occ_capture_ack) |-> $past(occ_capture_req) || $past(cut_q));

  a_ack_falls_after_req :
  assert property ($fell(occ_capture_ack) |-> !$past(occ_capture_req));

  a_start_in_shift :
  assert property (start |-> in_shift && mode_q && occ_capture_req && !(|join_q));

  a_start_leaves_shift :
  assert property (start |=> in_pre);

  // SHIFT
  a_cond_shift :
  assert property (cond_shift |-> chain_shift_en && in_shift && !occ_capture_req && !(|join_q));

  a_shift_open :
  assert property (shift_open_q == (in_shift && !(|join_q)));

  a_slow_early :
  assert property (!rst_early_n |-> !(|slow_en));

  a_shift_error :
  assert property (chain_shift_en && !cond_shift |=> ev_shift);

  a_mission_quiet :
  assert property (!mode_q |-> !(|fire) && !(|slow_en) && !(|scan_q) && !cond_shift);

  // EVENTS
  a_ack_event :
  assert property ($rose(occ_capture_ack) |=> ev_ack);

  a_ack_event_once :
  assert property (ev_ack |=> !ev_ack);

  a_start_event :
  assert property (start |=> ev_start);

  a_withdrawn_in_capture :
  assert property (withdrawn_q |-> in_capture);

  a_request_lost :
  assert property (ev_withdrawn |-> $past(
      (in_capture || in_shift) && !occ_capture_req
  ) || $past(
      cut_q
  ));

  a_mission_event :
  assert property (ev_mission |-> $past(!mode_q) && $past(in_shift) && $past(occ_capture_req));

  // WITHDRAWAL
  // Kept from the request alone: a low request in any cycle from r + 1 to A - 1 withdraws the
  // capture, and the next start begins a new one.
  logic dropped_q;
  logic post_prev_q;
  logic late_drop_q;  // first low request in a post-capture settle cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q   <= 1'b0;
      post_prev_q <= 1'b0;
      late_drop_q <= 1'b0;
    end else begin
      post_prev_q <= in_post;
      late_drop_q <= in_post && !occ_capture_req && !dropped_q;
      if (start) dropped_q <= 1'b0;
      else if (in_capture && !occ_capture_req) dropped_q <= 1'b1;
    end
  end

  a_ack_unless_withdrawn :
  assert property (post_prev_q && !in_post |-> occ_capture_ack == !dropped_q);

  a_withdrawal_reported :
  assert property (in_capture && !occ_capture_req && !dropped_q |=> ev_withdrawn);

  // PER DOMAIN
  genvar d;
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_dom
      a_service_onehot :
      assert property ($onehot({join_q[d], service_q[d], held_q[d]}));

      a_join_no_fire :
      assert property (join_q[d] |-> !fire[d]);

      a_join_closed :
      assert property (join_q[d] |-> !scan_q[d] && !slow_en[d]);

      // Fire rises in the burst phase of a capture, for a taking part at-speed domain that is
      // not held.
      a_fire_rises_in_burst :
      assert property ($rose(
          fire[d]
      ) |-> in_burst && $past(
          part_q[d] && !slow_q[d] && !held_q[d] && !done_seen[d]
      ));

      a_fire_falls_on_done :
      assert property ($fell(fire[d]) |-> $past(done_seen[d]));

      a_fire_holds :
      assert property (fire[d] && !done_seen[d] |=> fire[d]);

      // CONDITION BITS
      a_cond_changes_at_start :
      assert property (!$stable(
          cap_cond[OCC_SLOTS*d+:OCC_SLOTS]
      ) |-> $past(
          start && !fire[d] && !done_seen[d]
      ));

      // GATES
      a_slow_then_fast :
      assert property ($rose(fire[d]) |-> !slow_en[d] && !$past(slow_en[d]));

      a_slow_not_fire :
      assert property (slow_en[d] |-> !fire[d]);

      a_slow_in_service :
      assert property (slow_en[d] |-> service_q[d]);

      a_slow_returning :
      assert property (slow_en[d] && done_seen[d] |-> in_shift && !slot_q[d]);

      a_slot_in_capture :
      assert property (slot_q[d] |-> in_burst && part_q[d] && slow_q[d]);

      // SCAN ENABLES
      a_scan_after_slow :
      assert property (slow_en[d] |=> $stable(scan_q[d]));

      a_scan_pin_after_slow :
      assert property (slow_en[d] ##1 $stable(test_mode) |-> $stable(dom_scan_en[d]));

      a_scan_low_in_capture :
      assert property (in_capture && part_q[d] |-> !scan_q[d]);

      a_scan_low_when_held :
      assert property (held_q[d] && $past(held_q[d]) |-> !scan_q[d]);

      a_scan_in_service :
      assert property (in_shift && service_q[d] && $past(service_q[d] && in_shift) |-> scan_q[d]);

      // WATCHDOG
      a_watch_bound :
      assert property (watch_q[OCC_LIMIT_W*d+:OCC_LIMIT_W] <= limit_q);

      a_lost_once :
      assert property (ev_lost[d] |-> held_q[d] && !$past(held_q[d]));

      a_held_keeps_cond :
      assert property (held_q[d] && $past(held_q[d]) |-> $stable(cap_cond[OCC_SLOTS*d+:OCC_SLOTS]));

      c_lost :
      cover property (ev_lost[d]);

      c_return :
      cover property (held_q[d] ##1 service_q[d]);

      c_slow_burst :
      cover property (slot_q[d]);
    end
  endgenerate

  // CAPTURES
  c_together :
  cover property ($rose(occ_capture_ack) && !stagger_q && $countones(part_q) > 1);

  c_staggered :
  cover property ($rose(occ_capture_ack) && stagger_q && $countones(part_q) > 1);

  c_withdrawn :
  cover property (ev_withdrawn);

  c_mission :
  cover property (ev_mission);

  c_withdrawn_at_end :
  cover property (post_prev_q && !in_post && late_drop_q);

  c_lost_before_start :
  cover property (ev_withdrawn && $past(in_shift && !cut_q));

  c_cut :
  cover property ($rose(occ_capture_ack) && $past(cut_q));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_occ_seq gd_occ_seq_chk #(
    .NDOM(NDOM),
    .STATE_W(ST_W)
) u_seq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_early_n    (rst_early_n),
    .occ_capture_req(occ_capture_req),
    .occ_capture_ack(occ_capture_ack),
    .chain_shift_en (chain_shift_en),
    .cond_shift     (cond_shift),
    .mode_q         (mode_q),
    .cut_q          (cut_q),
    .shift_open_q   (shift_open_q),
    .test_mode      (test_mode),
    .state_q        (state_q),
    .in_shift       (state_q[ST_SHIFT]),
    .in_pre         (state_q[ST_PRE]),
    .in_burst       (state_q[ST_BURST]),
    .in_post        (state_q[ST_POST]),
    .in_ack         (state_q[ST_ACK]),
    .start          (start),
    .withdrawn_q    (withdrawn_q),
    .stagger_q      (stagger_q),
    .limit_q        (limit_q),
    .fire           (fire),
    .done_seen      (done_seen),
    .cap_cond       (cap_cond),
    .slow_en        (slow_en),
    .slot_q         (slot_q),
    .dom_scan_en    (dom_scan_en),
    .scan_q         (scan_q),
    .join_q         (join_q),
    .service_q      (service_q),
    .held_q         (held_q),
    .part_q         (part_q),
    .slow_q         (slow_q),
    .watch_q        (watch_q),
    .ev_lost        (ev_lost),
    .ev_mission     (ev_mission),
    .ev_withdrawn   (ev_withdrawn),
    .ev_shift       (ev_shift),
    .ev_ack         (ev_ack),
    .ev_start       (ev_start)
);
