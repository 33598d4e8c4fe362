// Gates, slots and capture progress of the NDOM = 2 clock controller with free clocks.
module gd_occ_formal (
    input wire        step,             // formal time base
    input wire        clk,
    input wire        rst_n,
    input wire        presetn,
    input wire        test_mode,
    input wire [ 1:0] dom_clk_in,
    input wire [ 1:0] dom_stop,
    input wire        chain_shift_en,
    input wire        occ_capture_req,
    input wire        occ_cond_si,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot
);

  localparam integer NDOM = 2;
  localparam integer RESET_EDGES = 4;  // rst_n low for four edges of every running clock

`ifdef GD_OCC_RETURN
  localparam integer LIMIT = 1;  // watchdog limit N written before the first request
`elsif GD_OCC_COVER
  localparam integer LIMIT = 2;
`else
  localparam integer LIMIT = 6;
`endif

`ifdef GD_OCC_CAPTURES
  localparam integer K = 2;  // a running clock holds a level for at most K steps
  localparam integer R = K;  // largest ratio of a domain period to the clk period

  // Latency bound from the specification with P = Q = 1, in clk cycles. The wait is the return
  // to low of the previous capture, and each burst of the staggered order ends at done or at the
  // watchdog, whichever comes first.
  localparam integer RETURN_WAIT = (3 * R + 2) < (LIMIT + 1) ? (3 * R + 2) : (LIMIT + 1);
  localparam integer BURST_MAX = ((8 * R + 2) < LIMIT ? (8 * R + 2) : LIMIT) + 1;
  localparam integer LATENCY_MAX = RETURN_WAIT + 3 + NDOM * (BURST_MAX > 4 ? BURST_MAX : 4);
`endif

  `include "gd_occ_params.vh"

  // DESIGN UNDER TEST
  wire [NDOM-1:0] dom_clk_out;
  wire [NDOM-1:0] dom_scan_en;
  wire            occ_capture_ack;
  wire            occ_cond_so;
  wire            pready;
  wire [    31:0] prdata;
  wire            pslverr;
  wire            irq;

  gd_occ #(
      .NDOM(NDOM)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .test_mode      (test_mode),
      .dom_clk_in     (dom_clk_in),
      .dom_clk_out    (dom_clk_out),
      .dom_scan_en    (dom_scan_en),
      .chain_shift_en (chain_shift_en),
      .occ_capture_req(occ_capture_req),
      .occ_capture_ack(occ_capture_ack),
      .occ_cond_si    (occ_cond_si),
      .occ_cond_so    (occ_cond_so),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  // INTERNALS
  wire            ctl_rst_n = dut.ctl_rst_n;
  wire [NDOM-1:0] fire = dut.fire;
  wire [     7:0] cap_cond = dut.cap_cond;
  wire [NDOM-1:0] held = dut.status_held;
  wire [NDOM-1:0] joining = dut.status_join;
  wire [NDOM-1:0] fast_open;
  wire [NDOM-1:0] slow_open;
  wire [NDOM-1:0] pulse_rst_n;

  assign fast_open[0]   = dut.g_dom[0].u_clkout.u_fast_gate.en_latch;
  assign fast_open[1]   = dut.g_dom[1].u_clkout.u_fast_gate.en_latch;
  assign slow_open[0]   = dut.g_dom[0].u_clkout.u_slow_gate.en_latch;
  assign slow_open[1]   = dut.g_dom[1].u_clkout.u_slow_gate.en_latch;
  assign pulse_rst_n[0] = dut.g_dom[0].u_pulse.dom_rst_n;
  assign pulse_rst_n[1] = dut.g_dom[1].u_pulse.dom_rst_n;

  // STEP HISTORY
  // These flops are clocked by step, which the script turns into the formal time step, so each
  // holds the value of the step before.
  reg clk_q = 1'b1;
  reg [NDOM-1:0] dom_clk_q = 2'b11;
  reg rst_n_q;
  reg test_mode_q;
  reg [56:0] sampled_q;  // inputs that come from flops on clk
  reg [NDOM-1:0] fast_open_q;
  reg [NDOM-1:0] scan_q;
  reg [NDOM-1:0] fire_q;
  reg [2:0] clk_low_edges_q = 3'd0;  // edges of clk with rst_n low, saturating
  reg [2:0] dom_low_edges_0_q = 3'd0;
  reg [2:0] dom_low_edges_1_q = 3'd0;
  reg released_q = 1'b0;  // the first reset has ended
  reg started_q = 1'b0;
  reg [NDOM-1:0] fast_known_q = 2'b00;
  reg [NDOM-1:0] slow_known_q = 2'b00;

  wire [56:0] sampled = {
    occ_capture_req, chain_shift_en, occ_cond_si, psel, penable, pwrite, pstrb, pprot, paddr, pwdata
  };
  wire clk_rise = clk && !clk_q;
  wire [NDOM-1:0] dom_rise = dom_clk_in & ~dom_clk_q;
  wire rst_rise = rst_n && !rst_n_q;

  always @(posedge step) begin
    started_q   <= 1'b1;
    clk_q       <= clk;
    dom_clk_q   <= dom_clk_in;
    rst_n_q     <= rst_n;
    test_mode_q <= test_mode;
    sampled_q   <= sampled;
    fast_open_q <= fast_open;
    scan_q      <= dom_scan_en;
    fire_q      <= fire;

    if (rst_n_q) clk_low_edges_q <= 3'd0;
    else if (clk_rise && clk_low_edges_q != 3'd7) clk_low_edges_q <= clk_low_edges_q + 3'd1;

    if (rst_n_q) dom_low_edges_0_q <= 3'd0;
    else if (dom_rise[0] && dom_low_edges_0_q != 3'd7)
      dom_low_edges_0_q <= dom_low_edges_0_q + 3'd1;

    if (rst_n_q) dom_low_edges_1_q <= 3'd0;
    else if (dom_rise[1] && dom_low_edges_1_q != 3'd7)
      dom_low_edges_1_q <= dom_low_edges_1_q + 3'd1;

    if (rst_rise) released_q <= 1'b1;

    // A latch is known once it has been open while its enable was in reset.
    fast_known_q <= fast_known_q | (~dom_clk_in & ~pulse_rst_n);
    slow_known_q <= slow_known_q | {NDOM{!clk && !ctl_rst_n}};
  end

  wire checking = &fast_known_q && &slow_known_q;

  // ENVIRONMENT
  // test_mode is static. The request, the shift enable, the chain head and the APB request change
  // only at rising edges of clk. A low pulse of rst_n lasts four edges of clk and of each domain
  // clock. Task stopped also lets a domain clock that has stopped miss a later pulse entirely.
  wire reset_long = clk_low_edges_q >= RESET_EDGES &&
      dom_low_edges_0_q >= RESET_EDGES && dom_low_edges_1_q >= RESET_EDGES;
`ifdef GD_OCC_STOPPED
  wire reset_kept = clk_low_edges_q >= RESET_EDGES &&
      (dom_low_edges_0_q >= RESET_EDGES || dom_low_edges_0_q == 3'd0) &&
      (dom_low_edges_1_q >= RESET_EDGES || dom_low_edges_1_q == 3'd0);
`else
  wire reset_kept = reset_long;
`endif

  always @(*) begin
    if (started_q) assume (test_mode == test_mode_q);
    if (started_q && !clk_rise) assume (sampled == sampled_q);
`ifndef GD_OCC_CAPTURES
    if (!released_q && !rst_n) assume (!presetn);
`endif
    if (!released_q && rst_rise) assume (reset_long);
    if (!started_q) assume (!rst_n);
    if (released_q && rst_rise) assume (reset_kept);
  end

`ifdef GD_OCC_GATES
  // GATES AND SCAN ENABLES
  always @(*) begin
    if (checking) begin
      p_gates_exclusive_0 : assert (!(fast_open[0] && slow_open[0]));
      p_gates_exclusive_1 : assert (!(fast_open[1] && slow_open[1]));
      // The control reset clears the scan enables at any edge, which can cut a shift short.
      if (ctl_rst_n && scan_q[0] != dom_scan_en[0])
        p_scan_en_stable_0 : assert (!fast_open[0] && !fast_open_q[0] && !slow_open[0]);
      if (ctl_rst_n && scan_q[1] != dom_scan_en[1])
        p_scan_en_stable_1 : assert (!fast_open[1] && !fast_open_q[1] && !slow_open[1]);
    end
    if (!test_mode) begin
      p_mission_clock : assert (dom_clk_out == dom_clk_in);
      p_mission_scan_en : assert (dom_scan_en == 2'b00);
    end
  end

  // HANDSHAKE
  reg req_cycle_q;
  reg ack_cycle_q;

  always @(posedge clk) begin
    req_cycle_q <= occ_capture_req;
    ack_cycle_q <= occ_capture_ack;
  end

  always @(*) begin
    if (checking && ctl_rst_n) begin
      if (occ_capture_ack && !ack_cycle_q) p_ack_rises_on_request : assert (req_cycle_q);
      if (!occ_capture_ack && ack_cycle_q) p_ack_falls_after_request : assert (!req_cycle_q);
    end
  end
`endif

`ifdef GD_OCC_SLOTS
  // SLOT REFERENCE
  // Edge n of a domain clock after fire rises is edge_now == n, counted from what the generator
  // samples, which is the value of fire in the step before the edge. The count goes on through a
  // control reset, as the generator does when its own clock misses the reset.
  genvar d;
  for (d = 0; d < NDOM; d = d + 1) begin : g_slot
    reg  [3:0] edge_q;
    reg  [3:0] edge_now;
    reg        fire_seen_q;
    reg        reset_since_fire_q;
    reg  [3:0] cond_q;
    wire [3:0] cond_now = cap_cond[4*d+:4];

    always @(*) begin
      if (!dom_rise[d]) edge_now = edge_q;
      else if (fire_q[d] && !fire_seen_q) edge_now = 4'd1;
      else if (edge_q != 4'd0 && edge_q != 4'd8) edge_now = edge_q + 4'd1;
      else edge_now = edge_q;
    end

    always @(posedge step) begin
      if (!pulse_rst_n[d]) begin
        edge_q      <= 4'd0;
        fire_seen_q <= 1'b0;
      end else if (dom_rise[d]) begin
        edge_q      <= edge_now;
        fire_seen_q <= fire_q[d];
        if (edge_now == 4'd1) begin
          cond_q             <= cond_now;
          reset_since_fire_q <= 1'b0;
        end
      end
      if (!ctl_rst_n) reset_since_fire_q <= 1'b1;
    end

    // Edges 4 to 7 end slots 0 to 3, so the low two bits of the count are the slot.
    always @(*) begin
      if (checking && dom_rise[d] && fast_open[d]) begin
        p_slot : assert (edge_now >= 4'd4 && edge_now <= 4'd7);
        p_slot_bit : assert (reset_since_fire_q || cond_q[edge_now[1:0]]);
      end
    end
  end
`endif

`ifdef GD_OCC_CAPTURES
  // CAPTURE ENVIRONMENT
  // Each reset is released once, presetn after four edges of clk, and never asserted again. APB
  // transfers are legal and write whole words to the first eight registers. The watchdog limit is
  // LIMIT, both settle counts are 1, and every other setting is free. The request rises only after
  // both are written and every domain has joined, and while the acknowledge is low, and it falls
  // only after the acknowledge has risen. The shift enable and the chain head are held low.
  reg         presetn_q = 1'b0;
  reg         apb_setup_q = 1'b0;
  reg  [56:0] apb_request_q;
  reg         limit_written_q = 1'b0;
  reg         settle_written_q = 1'b0;
  reg         req_cycle_q = 1'b0;
  reg         ack_cycle_q = 1'b0;

  wire        apb_write_done = psel && penable && pwrite && !pslverr;

  reg         joined_q = 1'b0;

  always @(posedge step) begin
    presetn_q <= presetn;
    if (released_q && ctl_rst_n && joining == 2'b00) joined_q <= 1'b1;
  end

  always @(posedge clk) begin
    apb_setup_q   <= psel && !penable;
    apb_request_q <= sampled;
    req_cycle_q   <= occ_capture_req;
    ack_cycle_q   <= occ_capture_ack;
    if (!dut.reg_rst_n) begin
      limit_written_q  <= 1'b0;
      settle_written_q <= 1'b0;
    end else begin
      if (apb_write_done && paddr[11:2] == OCC_ADDR_LIMIT[11:2]) limit_written_q <= 1'b1;
      if (apb_write_done && paddr[11:2] == OCC_ADDR_SETTLE[11:2]) settle_written_q <= 1'b1;
    end
  end

  always @(*) begin
    if (!started_q || (!released_q && clk_low_edges_q < RESET_EDGES)) assume (!presetn);
    if (started_q && presetn_q) assume (presetn);
    if (released_q) assume (rst_n);
    if (penable) assume (psel && apb_setup_q);
    if (apb_setup_q) assume (psel && penable && sampled[51:0] == apb_request_q[51:0]);
    if (psel && pwrite) assume (pstrb == 4'hF);
    if (psel && paddr[11:2] == OCC_ADDR_LIMIT[11:2]) assume (pwdata[7:0] == LIMIT[7:0]);
    if (psel && paddr[11:2] == OCC_ADDR_SETTLE[11:2])
      assume (pwdata[3:0] == 4'd0 && pwdata[11:8] == 4'd0);
    if (occ_capture_req) assume (limit_written_q && settle_written_q && joined_q);
    if (psel) assume (paddr[11:5] == 7'd0 && paddr[1:0] == 2'd0);
    assume (!chain_shift_en && !occ_cond_si && pprot == 3'd0);
    if (occ_capture_req && !req_cycle_q) assume (!ack_cycle_q);
    if (!occ_capture_req && req_cycle_q) assume (ack_cycle_q);
  end

  // CLOCKS
  // A clock that has not stopped holds a level for at most K steps.
  reg [1:0] clk_hold_q = 2'd0;
  reg [1:0] dom_hold_0_q = 2'd0;
  reg [1:0] dom_hold_1_q = 2'd0;

  always @(posedge step) begin
    clk_hold_q   <= clk == clk_q ? clk_hold_q + 2'd1 : 2'd0;
    dom_hold_0_q <= dom_clk_in[0] == dom_clk_q[0] ? dom_hold_0_q + 2'd1 : 2'd0;
    dom_hold_1_q <= dom_clk_in[1] == dom_clk_q[1] ? dom_hold_1_q + 2'd1 : 2'd0;
  end

  wire clk_held = clk == clk_q;
  wire [NDOM-1:0] dom_held = ~(dom_clk_in ^ dom_clk_q);
`endif

`ifdef GD_OCC_PROGRESS
  // A domain clock can stop for good once both domains have joined, and one of them at most.
  reg  [NDOM-1:0] stopped_q = 2'b00;

  wire [NDOM-1:0] stopped = stopped_q | dom_stop;

  always @(posedge step) stopped_q <= stopped;

  always @(*) begin
    if (started_q) begin
      assume (!(clk_held && clk_hold_q >= K - 1));
      if (!stopped[0]) assume (!(dom_held[0] && dom_hold_0_q >= K - 1));
      if (!stopped[1]) assume (!(dom_held[1] && dom_hold_1_q >= K - 1));
    end
    if (stopped[0]) assume (dom_held[0]);
    if (stopped[1]) assume (dom_held[1]);
    if (dom_stop != 2'b00) assume (joined_q);
    assume (stopped != 2'b11);
  end

  // ACKNOWLEDGE IN TIME
  // Cycles from q with the request high and no acknowledge yet. The sequencer sees no request
  // while the control is in reset.
  reg [6:0] waiting_q = 7'd0;

  always @(posedge clk) begin
    if (occ_capture_req && !occ_capture_ack && ctl_rst_n) waiting_q <= waiting_q + 7'd1;
    else waiting_q <= 7'd0;
  end

  always @(*) begin
    p_acknowledged : assert (waiting_q <= LATENCY_MAX[6:0]);
  end
`endif

`ifdef GD_OCC_COVER
  always @(*) assume (test_mode);

  // CAPTURE KINDS
  // Both domains fire together in a capture, cleared while the acknowledge is high.
  reg [NDOM-1:0] held_cycle_q = 2'b00;
  reg            together_q = 1'b0;

  always @(posedge clk) begin
    held_cycle_q <= held;
    if (occ_capture_ack || !ctl_rst_n) together_q <= 1'b0;
    else together_q <= together_q || fire == 2'b11;
  end

  wire ack_rose = occ_capture_ack && !ack_cycle_q;

  always @(*) begin
    if (released_q && ctl_rst_n) begin
`ifdef GD_OCC_RETURN
      c_held_domain_returns : cover (|(held_cycle_q & ~held));
`else
      c_together_at_speed : cover (ack_rose && together_q);
      c_staggered : cover (ack_rose && dut.u_seq.stagger_q && dut.u_seq.part_q == 2'b11);
      c_domain_lost : cover (|(held & ~held_cycle_q));
`endif
    end
  end
`endif

endmodule
