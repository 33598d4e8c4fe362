// Bound assertions of the clock controller at its ports and across its clock gates.
module gd_occ_chk #(
    parameter integer NDOM = 4
) (
    input logic              clk,
    input logic              ctl_rst_n,
    input logic              test_mode,
    input logic [  NDOM-1:0] dom_clk_in,
    input logic [  NDOM-1:0] dom_clk_out,
    input logic [  NDOM-1:0] dom_scan_en,
    input logic              occ_capture_req,
    input logic              occ_capture_ack,
    input logic [  NDOM-1:0] fire,
    input logic [4*NDOM-1:0] cap_cond,
    input logic [  NDOM-1:0] status_held
);

  `include "gd_occ_params.vh"

  localparam integer EDGE_W = 4;
  localparam [EDGE_W-1:0] EDGE_FIRST_SLOT = 4'd4;
  localparam [EDGE_W-1:0] EDGE_LAST_SLOT = 4'd7;
  localparam [EDGE_W-1:0] EDGE_DONE = 4'd8;  // the reference stops counting here

  // The resets and clocks are sampled as data here, which no flop of the design does.
  /* verilator lint_off SYNCASYNCNET */

  // CONTROL RESET SEEN
  logic ctl_known_q;

  initial ctl_known_q = 1'b0;

  always @(posedge clk) begin
    if (!ctl_rst_n) ctl_known_q <= 1'b1;
  end

  // HANDSHAKE
  // The acknowledge is a flop on clk, so it rises in cycle A only on a request seen in A - 1, and
  // falls in c + 1 only on a request low in c.
  a_ack_rises_on_request :
  assert property (@(posedge clk) disable iff (!ctl_known_q || !ctl_rst_n)
      $rose(occ_capture_ack) |-> $past(occ_capture_req));

  a_ack_falls_after_request :
  assert property (@(posedge clk) disable iff (!ctl_known_q || !ctl_rst_n)
      $fell(occ_capture_ack) |-> $past(!occ_capture_req));

  // CAPTURE HISTORY
  // Flags of the capture in progress, cleared while the acknowledge is high.
  logic [NDOM-1:0] fire_q;
  logic            together_q;
  logic            staggered_q;
  logic            fired_before_q;
  logic            together;
  logic            staggered;

  // A domain fires once per capture, so a rise after any fall belongs to another domain.
  assign together  = $countones(fire) > 1;
  assign staggered = |(fire & ~fire_q) && (fired_before_q || |(fire_q & ~fire));

  always @(posedge clk or negedge ctl_rst_n) begin
    if (!ctl_rst_n) begin
      fire_q         <= '0;
      together_q     <= 1'b0;
      staggered_q    <= 1'b0;
      fired_before_q <= 1'b0;
    end else begin
      fire_q <= fire;
      if (occ_capture_ack) begin
        together_q     <= 1'b0;
        staggered_q    <= 1'b0;
        fired_before_q <= 1'b0;
      end else begin
        together_q     <= together_q || together;
        staggered_q    <= staggered_q || staggered;
        fired_before_q <= fired_before_q || |(fire_q & ~fire);
      end
    end
  end

  c_together_at_speed :
  cover property (@(posedge clk) disable iff (!ctl_known_q || !ctl_rst_n)
      together_q && $rose(occ_capture_ack));

  c_staggered_at_speed :
  cover property (@(posedge clk) disable iff (!ctl_known_q || !ctl_rst_n)
      staggered_q && $rose(occ_capture_ack));

  // PER DOMAIN
  genvar d;
  for (d = 0; d < NDOM; d++) begin : g_dom_chk
    logic                 fast_open;
    logic                 slow_open;
    logic                 pulse_rst_n;
    logic [OCC_SLOTS-1:0] cond;
    logic [   EDGE_W-1:0] edge_q;  // edges of the domain clock since fire rose
    logic [   EDGE_W-1:0] edge_now;
    logic                 fire_seen_q;
    logic                 tracked_q;  // the generator has been reset
    logic                 known;
    logic                 reset_since_fire_q;
    logic                 fire_clk_q;
    logic                 blind;
    logic                 open_clk_q;
    logic                 scan_clk_q;
    logic                 mode_clk_q;

    // The latched enables of the behavioural gates are read by name.
    assign fast_open   = g_dom[d].u_clkout.u_fast_gate.en_latch;
    assign slow_open   = g_dom[d].u_clkout.u_slow_gate.en_latch;
    assign pulse_rst_n = g_dom[d].u_pulse.dom_rst_n;
    assign cond        = cap_cond[d*OCC_SLOTS+:OCC_SLOTS];
    assign known       = ctl_known_q && tracked_q;

    initial tracked_q = 1'b0;

    // GATES
    // Both latches change only while their clock is low, so sampling them at every edge of either
    // clock sees every value they take.
    a_gates_exclusive_clk :
    assert property (@(edge clk) disable iff (!known) !(fast_open && slow_open));

    a_gates_exclusive_dom :
    assert property (@(edge dom_clk_in[d]) disable iff (!known) !(fast_open && slow_open));

    // The scan enable is a flop on clk, so a change at an edge is seen one edge later. The
    // previous cycle is kept in explicit flops, because Verilator gives wrong results for |=> and
    // $stable on signals declared inside a generate loop. A change of test_mode outside a reset
    // is not protected.
    always @(posedge clk) begin
      open_clk_q <= fast_open || slow_open;
      scan_clk_q <= dom_scan_en[d];
      mode_clk_q <= test_mode;
    end

    a_scan_en_stable_open :
    assert property (@(posedge clk) disable iff (!known || !ctl_rst_n)
        open_clk_q && test_mode == mode_clk_q |-> dom_scan_en[d] == scan_clk_q);

    // SLOT REFERENCE
    // Edge n of the domain clock after fire rises is edge_now == n. The reference keeps counting
    // through a control reset, as the generator does when its own clock misses the reset.
    assign edge_now = (fire[d] && !fire_seen_q) ? 4'd1 :
        (edge_q != 4'd0 && edge_q != EDGE_DONE) ? edge_q + 4'd1 : edge_q;

    always @(posedge dom_clk_in[d]) begin
      if (!pulse_rst_n) begin
        edge_q      <= '0;
        fire_seen_q <= 1'b0;
        tracked_q   <= 1'b1;
      end else begin
        edge_q      <= edge_now;
        fire_seen_q <= fire[d];
      end
    end

    // A control reset during a burst can change the capture fields under it.
    always @(posedge clk) begin
      fire_clk_q <= fire[d];
      if (!ctl_rst_n) reset_since_fire_q <= 1'b1;
      else if (fire[d] && !fire_clk_q) reset_since_fire_q <= 1'b0;
    end

    assign blind = (reset_since_fire_q || !ctl_rst_n) && !(fire[d] && !fire_clk_q);

    a_fast_pulse_in_slot :
    assert property (@(posedge dom_clk_in[d]) disable iff (!known)
        fast_open |-> edge_now >= EDGE_FIRST_SLOT && edge_now <= EDGE_LAST_SLOT &&
        (blind || cond[edge_now[1:0]]));

    // MISSION MODE
    a_mission_clock_clk :
    assert property (@(edge clk) !test_mode |-> dom_clk_out[d] == dom_clk_in[d]);

    a_mission_clock_dom :
    assert property (@(edge dom_clk_in[d]) !test_mode |-> dom_clk_out[d] == dom_clk_in[d]);

    a_mission_scan_en :
    assert property (@(posedge clk) !test_mode |-> !dom_scan_en[d]);

    // COVER POINTS
    c_fast_pulse :
    cover property (@(posedge dom_clk_in[d]) disable iff (!known)
        fast_open && !blind);

    c_domain_lost :
    cover property (@(posedge clk) disable iff (!ctl_known_q || !ctl_rst_n) $rose(status_held[d]));

    c_held_domain_returns :
    cover property (@(posedge clk) disable iff (!ctl_known_q || !ctl_rst_n) $fell(status_held[d]));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_occ gd_occ_chk #(
    .NDOM(NDOM)
) u_occ_chk (
    .clk            (clk),
    .ctl_rst_n      (ctl_rst_n),
    .test_mode      (test_mode),
    .dom_clk_in     (dom_clk_in),
    .dom_clk_out    (dom_clk_out),
    .dom_scan_en    (dom_scan_en),
    .occ_capture_req(occ_capture_req),
    .occ_capture_ack(occ_capture_ack),
    .fire           (fire),
    .cap_cond       (cap_cond),
    .status_held    (status_held)
);
