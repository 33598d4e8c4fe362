module gd_occ_tb_cover #(
    parameter integer NDOM = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            presetn,
    input logic            test_mode,
    input logic            occ_capture_req,
    input logic            occ_capture_ack,
    input logic            busy,
    input logic [NDOM-1:0] held,
    input logic [NDOM-1:0] ev_lost,
    input logic            ev_mission,
    input logic            ev_withdrawn,
    input logic            ev_shift,
    input logic            ev_mode,
    input logic            stagger,          // CTRL bit 0 in the cycle before
    input logic            chain,            // CTRL bit 1 in the cycle before
    input int              slow_pulses,
    input int              fast_pulses
);

  timeunit 1ps; timeprecision 1ps;

  // CAPTURE TRACKING
  // Sampled at the edge that ends each cycle. A capture runs from the rise of
  // busy to its fall, and its start cycle r is the cycle before the rise.
  int   cycle;
  logic busy_prev;
  logic req_prev;
  logic ack_prev;
  logic [NDOM-1:0] held_prev;
  logic [3:0] rst_hist;
  int   request_rise;
  int   ack_fall;
  bit   in_capture;
  bit   capture_stagger;
  bit   capture_chain;
  int   slow_start;
  int   fast_start;
  bit   reset_seen;

  // HITS
  bit hit_together_slow;
  bit hit_together_fast;
  bit hit_stagger_slow;
  bit hit_stagger_fast;
  bit hit_mixed;
  bit hit_chain_cond;
  bit hit_wait_after_capture;
  bit hit_reset_in_burst;
  bit hit_preset_in_capture;
  bit hit_held_return;
  bit hit_lost_in_burst;

  initial begin
    cycle = 0;
    busy_prev = 1'b0;
    req_prev = 1'b0;
    ack_prev = 1'b0;
    held_prev = '0;
    rst_hist = '0;
    request_rise = -100;
    ack_fall = -100;
    in_capture = 1'b0;
    capture_stagger = 1'b0;
    capture_chain = 1'b0;
    slow_start = 0;
    fast_start = 0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    bit slow;
    bit fast;
    hit_together_slow = 1'b0;
    hit_together_fast = 1'b0;
    hit_stagger_slow = 1'b0;
    hit_stagger_fast = 1'b0;
    hit_mixed = 1'b0;
    hit_chain_cond = 1'b0;
    hit_wait_after_capture = 1'b0;
    hit_reset_in_burst = 1'b0;
    hit_preset_in_capture = 1'b0;
    hit_held_return = 1'b0;
    hit_lost_in_burst = 1'b0;
    rst_hist = {rst_hist[2:0], rst_n};

    if (req_prev !== 1'b1 && occ_capture_req === 1'b1) request_rise = cycle;
    if (ack_prev === 1'b1 && occ_capture_ack !== 1'b1) ack_fall = cycle;

    // START
    if (busy === 1'b1 && busy_prev !== 1'b1 && test_mode === 1'b1) begin
      in_capture = 1'b1;
      capture_stagger = stagger;
      capture_chain = chain;
      slow_start = slow_pulses;
      fast_start = fast_pulses;
      reset_seen = 1'b0;
      hit_chain_cond = chain;
      hit_wait_after_capture = request_rise < cycle - 1 && request_rise <= ack_fall + 2;
    end

    // BURSTS AND RESETS
    slow = slow_pulses != slow_start;
    fast = fast_pulses != fast_start;
    if (in_capture && !reset_seen && rst_n === 1'b0 && (slow || fast) && occ_capture_ack !== 1'b1) begin
      hit_reset_in_burst = 1'b1;
      reset_seen = 1'b1;
    end
    if (in_capture && presetn === 1'b0) hit_preset_in_capture = 1'b1;
    if (in_capture && ev_lost != '0 && (slow || fast)) hit_lost_in_burst = 1'b1;

    // END
    if (in_capture && busy !== 1'b1) begin
      in_capture = 1'b0;
      hit_together_slow = !capture_stagger && slow;
      hit_together_fast = !capture_stagger && fast;
      hit_stagger_slow = capture_stagger && slow;
      hit_stagger_fast = capture_stagger && fast;
      hit_mixed = slow && fast;
    end

    if ((held_prev & ~held) != '0 && rst_hist == 4'hf) hit_held_return = 1'b1;

    busy_prev = busy;
    req_prev = occ_capture_req;
    ack_prev = occ_capture_ack;
    held_prev = held;
    cycle++;
  end

  // COVER POINTS
  // One statement each, because the simulator merges the cover statements of a
  // generate loop into one point.
  cover_together_slow :
  cover property (@(negedge clk) hit_together_slow);
  cover_together_fast :
  cover property (@(negedge clk) hit_together_fast);
  cover_stagger_slow :
  cover property (@(negedge clk) hit_stagger_slow);
  cover_stagger_fast :
  cover property (@(negedge clk) hit_stagger_fast);
  cover_mixed :
  cover property (@(negedge clk) hit_mixed);
  cover_chain_cond :
  cover property (@(negedge clk) hit_chain_cond);
  cover_err_lost :
  cover property (@(posedge clk) ev_lost != '0);
  cover_err_mission :
  cover property (@(posedge clk) ev_mission);
  cover_err_withdrawn :
  cover property (@(posedge clk) ev_withdrawn);
  cover_err_shift :
  cover property (@(posedge clk) ev_shift);
  cover_err_mode :
  cover property (@(posedge clk) ev_mode);
  cover_held_return :
  cover property (@(negedge clk) hit_held_return);
  cover_lost_in_burst :
  cover property (@(negedge clk) hit_lost_in_burst);
  cover_wait_after_capture :
  cover property (@(negedge clk) hit_wait_after_capture);
  cover_reset_in_burst :
  cover property (@(negedge clk) hit_reset_in_burst);
  cover_preset_in_capture :
  cover property (@(negedge clk) hit_preset_in_capture);

endmodule
