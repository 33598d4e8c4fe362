// Capture sequencer of the on-chip clock controller.
module gd_occ_seq #(
    parameter integer NDOM = 4
) (
    input wire clk,
    input wire rst_n,
    input wire rst_early_n,  // control reset one cycle ahead, closes the slow gates
    input wire test_mode,

    // CAPTURE HANDSHAKE AND SHIFT
    input  wire              occ_capture_req,
    output wire              occ_capture_ack,
    input  wire              chain_shift_en,
    output wire              cond_shift,
    input  wire [4*NDOM-1:0] cond_bits,

    // SETTINGS
    input wire            cfg_stagger,
    input wire [NDOM-1:0] cfg_enable,
    input wire [NDOM-1:0] cfg_slow,
    input wire [     3:0] cfg_pre,      // P - 1
    input wire [     3:0] cfg_post,     // Q - 1
    input wire [     7:0] cfg_limit,

    // DOMAIN HANDSHAKES AND GATES
    output wire [  NDOM-1:0] fire,
    input  wire [  NDOM-1:0] done,
    input  wire [  NDOM-1:0] closed,
    output wire [4*NDOM-1:0] cap_cond,
    output wire [  NDOM-1:0] slow_en,
    output wire [  NDOM-1:0] dom_scan_en,

    // STATUS
    output wire            status_mode,
    output wire            status_busy,
    output wire [NDOM-1:0] status_held,
    output wire [NDOM-1:0] status_join,
    output wire [NDOM-1:0] status_scan,

    // EVENTS, one cycle after the event
    output wire [  NDOM-1:0] ev_lost,
    output wire              ev_mission,
    output wire              ev_withdrawn,
    output wire              ev_shift,
    output wire              ev_mode,
    output wire              ev_ack,
    output wire [      15:0] ev_latency,
    output wire              ev_start,
    output wire [4*NDOM-1:0] ev_cond
);

  `include "gd_occ_params.vh"

  // SEQUENCER STATES, one-hot
  localparam integer ST_W = 5;
  localparam integer ST_SHIFT = 0;
  localparam integer ST_PRE = 1;  // cycles r + 1 to r + P
  localparam integer ST_BURST = 2;  // cycles b to e
  localparam integer ST_POST = 3;  // cycles e + 1 to e + Q
  localparam integer ST_ACK = 4;  // cycles A to c
  localparam [ST_W-1:0] STATE_ONE = 1;
  localparam [ST_W-1:0] S_SHIFT = STATE_ONE << ST_SHIFT;
  localparam [ST_W-1:0] S_PRE = STATE_ONE << ST_PRE;
  localparam [ST_W-1:0] S_BURST = STATE_ONE << ST_BURST;
  localparam [ST_W-1:0] S_POST = STATE_ONE << ST_POST;
  localparam [ST_W-1:0] S_ACK = STATE_ONE << ST_ACK;

  // CONSTANTS
  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] SLOT_LAST = {SLOT_W{1'b1}};
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam [OCC_SETTLE_W-1:0] SETTLE_ONE = 1;
  localparam [OCC_LIMIT_W-1:0] WATCH_ONE = 1;
  localparam [OCC_LAT_W-1:0] LATENCY_ONE = 1;
  localparam [OCC_LAT_W-1:0] LATENCY_MAX = {OCC_LAT_W{1'b1}};
  localparam [NDOM-1:0] DOM_ONE = 1;

  integer            d;

  // SYNCHRONIZERS
  // The mode synchronizer has no reset because the mode is taken from it while the control is in
  // reset.
  wire               mode_sync;
  wire    [NDOM-1:0] done_seen;
  wire    [NDOM-1:0] closed_seen;

  gd_sync_2ff u_mode_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (test_mode),
      .q    (mode_sync)
  );

  genvar g;
  generate
    for (g = 0; g < NDOM; g = g + 1) begin : g_dom
      gd_sync_2ff u_done_sync (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (done[g]),
          .q    (done_seen[g])
      );

      gd_sync_2ff u_closed_sync (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (closed[g]),
          .q    (closed_seen[g])
      );
    end
  endgenerate

  // STATE
  reg                         mode_q;
  reg                         cut_q;  // request high in the last cycle of the control reset
  reg  [            ST_W-1:0] state_q;
  reg  [            ST_W-1:0] state_next;
  reg                         shift_open_q;  // in shift with no domain joining
  reg  [    OCC_SETTLE_W-1:0] settle_q;
  reg  [    OCC_SETTLE_W-1:0] settle_next;
  reg                         withdrawn_q;
  reg                         ack_q;
  reg                         ack_rise_q;  // high in cycle A
  reg                         seen_q;  // request high since cycle q
  reg  [       OCC_LAT_W-1:0] latency_q;

  // CAPTURE REGISTERS
  reg                         stagger_q;
  reg  [    OCC_SETTLE_W-1:0] post_q;
  reg  [     OCC_LIMIT_W-1:0] limit_q;
  reg  [            NDOM-1:0] part_q;  // in service with the capture enable set in cycle r
  reg  [            NDOM-1:0] slow_q;
  reg  [      OCC_COND_W-1:0] cap_cond_q;
  reg  [      OCC_COND_W-1:0] cap_cond_next;

  // DOMAIN SERVICE, one-hot per domain
  reg  [            NDOM-1:0] join_q;
  reg  [            NDOM-1:0] service_q;
  reg  [            NDOM-1:0] held_q;
  reg  [            NDOM-1:0] scan_q;
  reg  [            NDOM-1:0] scan_next;
  reg  [            NDOM-1:0] fire_q;

  // BURSTS
  reg  [            NDOM-1:0] pending_q;  // taking part, burst not started
  reg  [            NDOM-1:0] slow_run_q;
  reg  [            NDOM-1:0] slot_q;  // slow gate opens for the current slot
  reg  [            NDOM-1:0] slot_next;
  reg  [          SLOT_W-1:0] slot_index_q;
  reg  [          SLOT_W-1:0] slot_index_next;
  reg  [       OCC_SLOTS-1:0] slot_field;

  // WATCHDOG
  reg  [NDOM*OCC_LIMIT_W-1:0] watch_q;
  reg  [NDOM*OCC_LIMIT_W-1:0] watch_next;
  reg  [            NDOM-1:0] watch_end;

  // EVENTS
  reg  [            NDOM-1:0] ev_lost_q;
  reg                         ev_mission_q;
  reg                         ev_withdrawn_q;
  reg                         ev_shift_q;
  reg                         ev_mode_q;
  reg                         ev_ack_q;
  reg  [       OCC_LAT_W-1:0] ev_latency_q;
  reg                         ev_start_q;
  reg  [      OCC_COND_W-1:0] ev_cond_q;

  // REQUEST DECISIONS
  wire                        in_shift;
  wire                        in_capture;
  wire                        settle_end;
  wire                        shift_cycle;
  wire [            NDOM-1:0] hs_low;
  wire                        start;
  wire                        start_mission;
  wire                        cut;
  wire                        request_lost;
  wire                        drop_capture;
  wire                        capture_end;
  wire                        ack_set;
  wire                        leave;

  assign in_shift = state_q[ST_SHIFT];
  assign in_capture = state_q[ST_PRE] || state_q[ST_BURST] || state_q[ST_POST];
  assign settle_end = (settle_q == {OCC_SETTLE_W{1'b0}});

  assign shift_cycle = chain_shift_en && shift_open_q && !occ_capture_req;

  assign hs_low = ~fire_q & ~done_seen;
  assign start = in_shift && mode_q && occ_capture_req && !(|join_q) && (&(held_q | hs_low));
  assign start_mission = in_shift && !mode_q && occ_capture_req;

  // A request cut by the control reset and still high in t0 is answered without a capture, so a
  // requester that was not reset can finish its handshake.
  assign cut = cut_q && mode_q && occ_capture_req;

  assign drop_capture = in_capture && !occ_capture_req && !withdrawn_q;
  assign request_lost = drop_capture || (in_shift && seen_q && !occ_capture_req) || cut;
  assign capture_end = state_q[ST_POST] && settle_end;
  assign ack_set = (capture_end && occ_capture_req && !withdrawn_q) || start_mission || cut;
  assign leave = (capture_end && !ack_set) || (state_q[ST_ACK] && !occ_capture_req);

  // DOMAIN DECISIONS
  wire [NDOM-1:0] join_wait;
  wire [NDOM-1:0] stall;
  wire [NDOM-1:0] lost;
  wire [NDOM-1:0] enter;
  wire [NDOM-1:0] back;
  wire [NDOM-1:0] service_next;

  assign join_wait = join_q & {NDOM{mode_q}};

  // fire and done_seen differ in service exactly while a burst waits for done or a handshake
  // waits to return to low.
  assign stall = (join_wait & ~(closed_seen & ~done_seen)) | (service_q & (fire_q ^ done_seen));
  assign lost = stall & watch_end;

  assign enter = join_wait & closed_seen & ~done_seen;
  assign back = held_q & {NDOM{in_shift && !start}} & hs_low & closed_seen;
  assign service_next = (service_q & ~lost) | enter | back;

  // BURST DECISIONS
  wire [NDOM-1:0] fast_run;
  wire [NDOM-1:0] running;
  wire [NDOM-1:0] pending_first;
  wire [NDOM-1:0] launch;
  wire            go;
  wire            burst_done;
  wire            slot_end;

  assign fast_run = fire_q & service_q;
  assign slot_end = (slot_index_q == SLOT_LAST);
  assign running = (fast_run & ~done_seen & ~lost) | (slow_run_q & {NDOM{!slot_end}});

  assign go = (state_q[ST_PRE] && settle_end) || (state_q[ST_BURST] && !(|running));
  assign pending_first = pending_q & (~pending_q + DOM_ONE);
  assign launch = go ? (stagger_q ? pending_first : pending_q) : {NDOM{1'b0}};
  assign burst_done = go && !(|pending_q);

  // NEXT STATE
  always @(*) begin
    state_next  = state_q;
    settle_next = settle_q;

    if (start) begin
      state_next  = S_PRE;
      settle_next = cfg_pre;
    end else if (start_mission || cut) begin
      state_next = S_ACK;
    end else if (burst_done) begin
      state_next  = S_POST;
      settle_next = post_q;
    end else if (go) begin
      state_next = S_BURST;
    end else if (capture_end) begin
      state_next = ack_set ? S_ACK : S_SHIFT;
    end else if (leave) begin
      state_next = S_SHIFT;
    end else if (state_q[ST_PRE] || state_q[ST_POST]) begin
      settle_next = settle_q - SETTLE_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= S_SHIFT;
      shift_open_q <= 1'b0;
      settle_q     <= {OCC_SETTLE_W{1'b0}};
      withdrawn_q  <= 1'b0;
      ack_q        <= 1'b0;
      ack_rise_q   <= 1'b0;
    end else begin
      state_q      <= state_next;
      shift_open_q <= state_next[ST_SHIFT] && !(|(join_q & ~enter & ~lost));
      settle_q     <= settle_next;
      ack_rise_q   <= ack_set;

      // The capture end wins, so a request first low in A - 1 is still reported as a withdrawal and
      // leaves nothing set for the next capture.
      if (capture_end) withdrawn_q <= 1'b0;
      else if (drop_capture) withdrawn_q <= 1'b1;

      if (ack_set) ack_q <= 1'b1;
      else if (leave) ack_q <= 1'b0;
    end
  end

  // LATENCY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q    <= 1'b0;
      latency_q <= {OCC_LAT_W{1'b0}};
    end else if ((in_shift && occ_capture_req && !seen_q) || cut) begin
      seen_q    <= 1'b1;
      latency_q <= LATENCY_ONE;
    end else if (leave || (in_shift && !occ_capture_req)) begin
      seen_q <= 1'b0;
    end else if (seen_q && latency_q != LATENCY_MAX) begin
      latency_q <= latency_q + LATENCY_ONE;
    end
  end

  // CAPTURE REGISTERS
  always @(*) begin
    cap_cond_next = cap_cond_q;
    for (d = 0; d < NDOM; d = d + 1) begin
      if (start && !held_q[d]) begin
        cap_cond_next[d*OCC_SLOTS+:OCC_SLOTS] = cond_bits[d*OCC_SLOTS+:OCC_SLOTS];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stagger_q  <= 1'b0;
      post_q     <= {OCC_SETTLE_W{1'b0}};
      limit_q    <= OCC_LIMIT_RESET;
      part_q     <= {NDOM{1'b0}};
      slow_q     <= {NDOM{1'b0}};
      cap_cond_q <= {OCC_COND_W{1'b0}};
    end else begin
      cap_cond_q <= cap_cond_next;
      if (start) begin
        stagger_q <= cfg_stagger;
        post_q    <= cfg_post;
        limit_q   <= cfg_limit;
        part_q    <= service_q & cfg_enable;
        slow_q    <= (held_q & slow_q) | (~held_q & cfg_slow);
      end
    end
  end

  // DOMAIN SERVICE AND SCAN ENABLES
  // A domain lost in cycle t keeps its scan enable through t + 1, while its slow gate closes, and
  // a return in t + 1 keeps it set.
  always @(*) begin
    for (d = 0; d < NDOM; d = d + 1) begin
      if (enter[d] || back[d] || (capture_end && part_q[d] && service_next[d])) begin
        scan_next[d] = 1'b1;
      end else if ((start && service_q[d] && cfg_enable[d]) || held_q[d]) begin
        scan_next[d] = 1'b0;
      end else begin
        scan_next[d] = scan_q[d];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_q <= {NDOM{1'b1}};
      service_q <= {NDOM{1'b0}};
      held_q <= {NDOM{1'b0}};
      scan_q <= {NDOM{1'b0}};
      fire_q <= {NDOM{1'b0}};
    end else begin
      join_q <= join_q & ~enter & ~lost;
      service_q <= service_next;
      held_q <= (held_q & ~back) | lost;
      scan_q <= scan_next;
      fire_q <= (fire_q & ~done_seen) | (launch & ~slow_q);
    end
  end

  // SLOW BURSTS
  always @(*) begin
    if (|(launch & slow_q)) slot_index_next = {SLOT_W{1'b0}};
    else if (|slow_run_q) slot_index_next = slot_index_q + SLOT_ONE;
    else slot_index_next = slot_index_q;

    for (d = 0; d < NDOM; d = d + 1) begin
      slot_field = cap_cond_q[d*OCC_SLOTS+:OCC_SLOTS];
      slot_next[d] = ((launch[d] && slow_q[d]) || (slow_run_q[d] && !slot_end)) &&
          slot_field[slot_index_next];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= {NDOM{1'b0}};
      slow_run_q   <= {NDOM{1'b0}};
      slot_q       <= {NDOM{1'b0}};
      slot_index_q <= {SLOT_W{1'b0}};
    end else begin
      if (start) pending_q <= service_q & cfg_enable;
      else pending_q <= pending_q & ~launch;

      slow_run_q   <= (launch & slow_q) | (slow_run_q & {NDOM{!slot_end}});
      slot_q       <= slot_next;
      slot_index_q <= slot_index_next;
    end
  end

  // WATCHDOG
  always @(*) begin
    for (d = 0; d < NDOM; d = d + 1) begin
      watch_end[d] = (watch_q[d*OCC_LIMIT_W+:OCC_LIMIT_W] == limit_q);
      if (stall[d] && !watch_end[d]) begin
        watch_next[d*OCC_LIMIT_W+:OCC_LIMIT_W] = watch_q[d*OCC_LIMIT_W+:OCC_LIMIT_W] + WATCH_ONE;
      end else begin
        watch_next[d*OCC_LIMIT_W+:OCC_LIMIT_W] = {OCC_LIMIT_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= {NDOM * OCC_LIMIT_W{1'b0}};
    end else begin
      watch_q <= watch_next;
    end
  end

  // MODE AND EVENTS
  // These flops have a synchronous reset, so the mode and a cut request load during the control
  // reset and an event of the last cycle before the reset still reaches the registers.
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_q         <= mode_sync;
      cut_q          <= occ_capture_req;
      ev_lost_q      <= {NDOM{1'b0}};
      ev_mission_q   <= 1'b0;
      ev_withdrawn_q <= 1'b0;
      ev_shift_q     <= 1'b0;
      ev_mode_q      <= 1'b0;
      ev_ack_q       <= 1'b0;
      ev_latency_q   <= {OCC_LAT_W{1'b0}};
      ev_start_q     <= 1'b0;
      ev_cond_q      <= {OCC_COND_W{1'b0}};
    end else begin
      cut_q          <= 1'b0;
      ev_lost_q      <= lost;
      ev_mission_q   <= start_mission;
      ev_withdrawn_q <= request_lost;
      ev_shift_q     <= chain_shift_en && !shift_cycle;
      ev_mode_q      <= mode_sync != mode_q;
      ev_ack_q       <= ack_rise_q;
      ev_latency_q   <= ack_rise_q ? latency_q : {OCC_LAT_W{1'b0}};
      ev_start_q     <= start;
      ev_cond_q      <= start ? cap_cond_next : {OCC_COND_W{1'b0}};
    end
  end

  // OUTPUTS
  // chain_shift_en and the request reach the slow gates through gates only, to open the gate in
  // the cycle of the shift. The early reset closes every slow gate in the cycle before the scan
  // enables fall.
  assign slow_en = (({NDOM{chain_shift_en && shift_open_q && !occ_capture_req}} & service_q) |
      slot_q) & {NDOM{rst_early_n}};
  assign cond_shift = shift_cycle;
  assign fire = fire_q;
  assign cap_cond = cap_cond_q;
  assign dom_scan_en = scan_q & {NDOM{test_mode}};
  assign occ_capture_ack = ack_q;

  assign status_mode = mode_q && rst_n;
  assign status_busy = !in_shift;
  assign status_held = held_q;
  assign status_join = join_q;
  assign status_scan = scan_q;

  assign ev_lost = ev_lost_q;
  assign ev_mission = ev_mission_q;
  assign ev_withdrawn = ev_withdrawn_q;
  assign ev_shift = ev_shift_q;
  assign ev_mode = ev_mode_q;
  assign ev_ack = ev_ack_q;
  assign ev_latency = ev_latency_q;
  assign ev_start = ev_start_q;
  assign ev_cond = ev_cond_q;

endmodule
