module gd_occ_tb_monitor #(
    parameter integer NDOM = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            presetn,
    input logic            test_mode,
    input logic [NDOM-1:0] dom_clk_in,
    input logic [NDOM-1:0] dom_clk_out,
    input logic [NDOM-1:0] dom_scan_en,
    input logic            chain_shift_en,
    input logic            occ_capture_ack,
    input logic            psel,
    input logic            penable,
    input logic            pwrite,
    input logic [    11:0] paddr,
    input logic [    31:0] pwdata,
    input logic [     3:0] pstrb,
    input logic            pslverr
);

  timeunit 1ps; timeprecision 1ps;

  localparam int REPORT_LIMIT = 20;
  localparam logic [9:0] WORD_CTRL = 10'h001;
  localparam logic [9:0] WORD_DOMAIN = 10'h002;
  localparam logic [9:0] WORD_SETTLE = 10'h004;
  localparam logic [31:0] CTRL_RESET = 32'h0;
  localparam logic [31:0] SETTLE_RESET = 32'h0303;

  // RESULT
  int     violations;
  string  first_violation;
  bit     armed;  // set once the power-on reset has filled every synchronizer
  longint armed_from;

  initial begin
    violations = 0;
    first_violation = "";
    armed = 1'b0;
    armed_from = 0;
  end

  function automatic void violation(input string text);
    violations++;
    if (violations == 1) first_violation = text;
    if (violations <= REPORT_LIMIT) $display("ERROR monitor: %s at %0t ps", text, $time);
  endfunction

  function automatic void arm();
    armed = 1'b1;
    armed_from = $time;
  endfunction

  // SKIP WINDOWS
  // Phases that overlap a window are exempt from the phase, source and scan
  // enable rules, because the spec lets a test_mode change or a reset in a
  // shift shorten one pulse there.
  longint skip_from[NDOM][$];
  longint skip_to  [NDOM][$];

  function automatic void add_skip(input int domain, input longint from_ps, input longint to_ps);
    skip_from[domain].push_back(from_ps);
    skip_to[domain].push_back(to_ps);
  endfunction

  function automatic bit skipped(input int domain, input longint from_ps, input longint to_ps);
    foreach (skip_from[domain][i])
      if (from_ps <= skip_to[domain][i] && to_ps >= skip_from[domain][i]) return 1'b1;
    return 1'b0;
  endfunction

  // CLK HISTORY
  longint clk_rise;
  longint clk_rise_prev;
  longint clk_fall;
  longint clk_high;
  longint clk_low;

  initial begin
    clk_rise = -1;
    clk_rise_prev = -1;
    clk_fall = -1;
    clk_high = 0;
    clk_low = 0;
  end

  always @(posedge clk) begin
    if (clk_fall >= 0) clk_low = $time - clk_fall;
    clk_rise_prev = clk_rise;
    clk_rise = $time;
  end

  always @(negedge clk) begin
    if (clk_rise >= 0) clk_high = $time - clk_rise;
    clk_fall = $time;
  end

  function automatic longint clk_period();
    return clk_rise - clk_rise_prev;
  endfunction

  function automatic longint clk_half();
    if (clk_high == 0 || clk_low == 0) return 0;
    return clk_high < clk_low ? clk_high : clk_low;
  endfunction

  // PER CYCLE STATE
  // Sampled in the middle of each cycle. rst_hist[k] and preset_hist[k] are
  // the pins k cycles ago, so a domain is in reset when [3] is low.
  logic   [     3:0] rst_hist;
  logic   [     3:0] preset_hist;
  logic   [NDOM-1:0] scan_mid;
  logic              shift_mid;
  logic              ack_mid;
  logic   [    31:0] ctrl_now;
  logic   [    31:0] ctrl_prev;  // in the previous cycle, the one a capture starts in
  logic   [    31:0] ctrl_next;
  logic   [    31:0] settle_now;
  logic   [    31:0] settle_prev;
  logic   [    31:0] settle_next;
  logic   [    31:0] domain_prev;
  logic   [    31:0] domain_now;
  logic   [    31:0] domain_next;

  // Capture stretches: a scan enable fall while the control is out of reset
  // opens one, and its rise closes it.
  bit                capture             [NDOM];
  bit                exempt              [NDOM];
  bit                pulsed              [NDOM];
  longint            fall_time           [NDOM];
  longint            last_pulse          [NDOM];
  int                settle_pre          [NDOM];
  int                settle_post         [NDOM];
  int                capture_slow_pulses [NDOM];
  int                capture_fast_pulses [NDOM];
  int                shift_pulses        [NDOM];

  initial begin
    rst_hist = '0;
    preset_hist = '0;
    scan_mid = '0;
    shift_mid = 1'b0;
    ack_mid = 1'b0;
    ctrl_now = CTRL_RESET;
    ctrl_prev = CTRL_RESET;
    ctrl_next = CTRL_RESET;
    settle_now = SETTLE_RESET;
    settle_prev = SETTLE_RESET;
    settle_next = SETTLE_RESET;
    domain_now = 32'h0;
    domain_prev = 32'h0;
    domain_next = 32'h0;
    for (int d = 0; d < NDOM; d++) begin
      capture[d] = 1'b0;
      exempt[d] = 1'b0;
      pulsed[d] = 1'b0;
      fall_time[d] = 0;
      last_pulse[d] = -1;
      settle_pre[d] = 0;
      settle_post[d] = 0;
      capture_slow_pulses[d] = 0;
      capture_fast_pulses[d] = 0;
      shift_pulses[d] = 0;
    end
  end

  function automatic logic [31:0] domain_reset();
    logic [31:0] value;
    value = 32'h0;
    for (int d = 0; d < NDOM; d++) value[d] = 1'b1;
    return value;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] value;
    value = old;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) value[8*lane+:8] = data[8*lane+:8];
    return value;
  endfunction

  always @(negedge clk) begin
    logic [NDOM-1:0] rose;
    logic [NDOM-1:0] fell;
    bit ctl_reset;
    bit reg_reset;
    bit written;
    rst_hist = {rst_hist[2:0], rst_n};
    preset_hist = {preset_hist[2:0], presetn};
    ctl_reset = rst_hist[3] !== 1'b1;
    reg_reset = preset_hist[3] !== 1'b1;

    // SHADOW SETTINGS
    ctrl_prev = ctrl_now;
    settle_prev = settle_now;
    domain_prev = domain_now;
    ctrl_now = reg_reset ? CTRL_RESET : ctrl_next;
    settle_now = reg_reset ? SETTLE_RESET : settle_next;
    domain_now = reg_reset ? domain_reset() : domain_next;
    ctrl_next = ctrl_now;
    settle_next = settle_now;
    domain_next = domain_now;
    written = psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pslverr === 1'b0;
    if (written && paddr[11:2] == WORD_CTRL) ctrl_next = merge(ctrl_now, pwdata, pstrb) & 32'h3;
    if (written && paddr[11:2] == WORD_SETTLE)
      settle_next = merge(settle_now, pwdata, pstrb) & 32'h0f0f;
    if (written && paddr[11:2] == WORD_DOMAIN) domain_next = merge(domain_now, pwdata, pstrb);

    // MISSION MODE SCAN ENABLES
    if (test_mode === 1'b0 && dom_scan_en !== '0)
      violation($sformatf("dom_scan_en 0x%0x in mission mode", dom_scan_en));

    // SETTLE AROUND CAPTURES
    rose = ~scan_mid & dom_scan_en;
    fell = scan_mid & ~dom_scan_en;
    for (int d = 0; d < NDOM; d++) begin
      if (!armed || test_mode !== 1'b1 || ctl_reset) begin
        capture[d] = 1'b0;
        continue;
      end
      if (fell[d]) begin
        capture[d] = 1'b1;
        exempt[d] = 1'b0;
        pulsed[d] = 1'b0;
        fall_time[d] = clk_rise;
        last_pulse[d] = -1;
        settle_pre[d] = int'(settle_prev[3:0]) + 1;
        settle_post[d] = int'(settle_prev[11:8]) + 1;
      end
      if (rose[d]) begin
        if (capture[d] && !exempt[d] && pulsed[d] &&
            clk_rise - last_pulse[d] < settle_post[d] * clk_period() &&
            !skipped(d, last_pulse[d], clk_rise))
          violation($sformatf("dom_scan_en[%0d] rose %0d ps after its last capture pulse, Q = %0d",
                              d, clk_rise - last_pulse[d], settle_post[d]));
        capture[d] = 1'b0;
      end
    end

    // A domain that stays low while others return was held, and its late
    // burst owes no post-capture settle.
    for (int d = 0; d < NDOM; d++)
      if (capture[d] && dom_scan_en[d] === 1'b0 &&
          (rose != '0 || (ack_mid === 1'b0 && occ_capture_ack === 1'b1)))
        exempt[d] = 1'b1;

    scan_mid = dom_scan_en;
    shift_mid = chain_shift_en;
    ack_mid = occ_capture_ack;
  end

  // DOMAIN CLOCKS
  longint in_change [NDOM];
  longint in_rise   [NDOM];
  longint in_high   [NDOM];
  longint in_low    [NDOM];
  longint phase_start[NDOM];
  longint out_rise  [NDOM];
  longint out_fall  [NDOM];
  longint in_rises  [NDOM][$];
  longint out_rises [NDOM][$];

  initial
    for (int d = 0; d < NDOM; d++) begin
      in_change[d] = -1;
      in_rise[d] = -1;
      in_high[d] = 0;
      in_low[d] = 0;
      phase_start[d] = -1;
      out_rise[d] = -1;
      out_fall[d] = -1;
    end

  function automatic void clear_rises();
    for (int d = 0; d < NDOM; d++) begin
      in_rises[d].delete();
      out_rises[d].delete();
    end
  endfunction

  function automatic longint shortest_half(input int domain);
    longint limit;
    limit = clk_half();
    if (in_high[domain] > 0 && in_high[domain] < limit) limit = in_high[domain];
    if (in_low[domain] > 0 && in_low[domain] < limit) limit = in_low[domain];
    return limit;
  endfunction

  // Called 1 ps after a transition of dom_clk_out, when every source edge of
  // the same time step has been recorded.
  function automatic void check_phase(input int domain, input bit level, input longint start,
                                      input longint now);
    longint limit;
    if (!armed || start < armed_from || skipped(domain, start, now)) return;
    limit = shortest_half(domain);
    if (now - start < limit)
      violation($sformatf("dom_clk_out[%0d] %s phase of %0d ps from %0d ps, shorter than %0d ps",
                          domain, level ? "low" : "high", now - start, start, limit));
  endfunction

  function automatic void check_rise(input int domain, input longint now);
    bit from_clk;
    bit from_dom;
    logic scan;
    from_clk = clk_rise == now;
    from_dom = in_rise[domain] == now;
    if (!armed || skipped(domain, now, now)) return;
    if (from_clk == from_dom) begin
      violation($sformatf("dom_clk_out[%0d] rose at %0d ps with %s", domain, now,
                          from_clk ? "both clk and dom_clk_in" : "neither clk nor dom_clk_in"));
      return;
    end
    if (test_mode !== 1'b1) return;

    // The scan enable of the cycle that the pulse ends.
    scan = from_clk ? scan_mid[domain] : dom_scan_en[domain];
    if (scan === 1'b1) begin
      shift_pulses[domain]++;
      if (from_dom)
        violation($sformatf("dom_clk_out[%0d] pulsed from its own clock while dom_scan_en is 1",
                            domain));
      else if (shift_mid !== 1'b1)
        violation($sformatf("dom_clk_out[%0d] shift pulse after a cycle without chain_shift_en",
                            domain));
      return;
    end

    if (from_clk) capture_slow_pulses[domain]++;
    else capture_fast_pulses[domain]++;
    if (!capture[domain]) return;
    if (!pulsed[domain] && now - fall_time[domain] < settle_pre[domain] * clk_period())
      violation($sformatf("dom_clk_out[%0d] capture pulse %0d ps after dom_scan_en fell, P = %0d",
                          domain, now - fall_time[domain], settle_pre[domain]));
    pulsed[domain] = 1'b1;
    last_pulse[domain] = now;
  endfunction

  // The scan enable changes only while the domain clock is low and not at
  // one of its edges. The fall when the control enters reset is exempt,
  // because slow pulses may still pass at the edge that begins the reset.
  function automatic void check_scan(input int domain, input longint now);
    if (!armed || test_mode !== 1'b1 || skipped(domain, now, now)) return;
    if (rst_hist[2] !== 1'b1 && rst_hist[3] === 1'b1) return;
    if (dom_clk_out[domain] !== 1'b0 || out_rise[domain] == now || out_fall[domain] == now)
      violation($sformatf("dom_scan_en[%0d] changed to %b while dom_clk_out[%0d] is high or moves",
                          domain, dom_scan_en[domain], domain));
  endfunction

  genvar d;
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_dom
      always @(dom_clk_in[d]) begin
        if (in_change[d] >= 0) begin
          if (dom_clk_in[d]) in_low[d] = $time - in_change[d];
          else in_high[d] = $time - in_change[d];
        end
        in_change[d] = $time;
        if (dom_clk_in[d]) begin
          in_rise[d] = $time;
          in_rises[d].push_back($time);
        end
      end

      always @(dom_clk_out[d]) begin
        if (dom_clk_out[d]) begin
          out_rise[d] = $time;
          out_rises[d].push_back($time);
        end else begin
          out_fall[d] = $time;
        end
      end

      always @(dom_clk_out[d]) begin
        longint now;
        bit level;
        now = $time;
        level = dom_clk_out[d];
        #1;
        if (phase_start[d] >= 0) check_phase(d, level, phase_start[d], now);
        phase_start[d] = now;
        if (level) check_rise(d, now);
      end

      always @(dom_scan_en[d]) begin
        longint now;
        now = $time;
        #1;
        check_scan(d, now);
      end

      always @(dom_clk_in[d] or dom_clk_out[d] or test_mode) begin
        #1;
        if (test_mode === 1'b0 && dom_clk_out[d] !== dom_clk_in[d])
          violation($sformatf("dom_clk_out[%0d] %b differs from dom_clk_in[%0d] %b in mission mode",
                              d, dom_clk_out[d], d, dom_clk_in[d]));
      end
    end
  endgenerate

endmodule
