module tb_occ #(
    parameter integer NDOM = 4
);

  timeunit 1ps; timeprecision 1ps;

`include "gd_occ_params.vh"

  localparam longint CLK_FIRST = 10000;
  localparam longint CLK_PERIOD = 2780;
  localparam int RUN_LIMIT = 200_000;  // cycles of a directed test
  localparam int TRACE_DEPTH = 1 << 16;
  localparam int REPORT_LIMIT = 10;
  localparam logic [NDOM-1:0] ALL_DOMAINS = {NDOM{1'b1}};

  // DUT PINS
  // Inputs start with declaration values, so that a test may drive them at
  // time 0 without racing an initial block.
  logic            clk;
  logic            rst_n = 1'b1;
  logic            presetn = 1'b1;
  logic            test_mode = 1'b0;
  logic [NDOM-1:0] dom_clk_in;
  logic [NDOM-1:0] dom_clk_out;
  logic [NDOM-1:0] dom_scan_en;
  logic            chain_shift_en = 1'b0;
  logic            occ_capture_req = 1'b0;
  logic            occ_capture_ack;
  logic            occ_cond_si = 1'b0;
  logic            occ_cond_so;
  logic [    11:0] paddr;
  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    31:0] pwdata;
  logic [     3:0] pstrb;
  logic [     2:0] pprot;
  logic            pready;
  logic [    31:0] prdata;
  logic            pslverr;
  logic            irq;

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

  gd_occ_tb_clocks #(
      .NDOM(NDOM)
  ) clocks (
      .clk       (clk),
      .dom_clk_in(dom_clk_in)
  );

  gd_occ_tb_apb apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  gd_occ_tb_monitor #(
      .NDOM(NDOM)
  ) monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .test_mode      (test_mode),
      .dom_clk_in     (dom_clk_in),
      .dom_clk_out    (dom_clk_out),
      .dom_scan_en    (dom_scan_en),
      .chain_shift_en (chain_shift_en),
      .occ_capture_ack(occ_capture_ack),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pslverr        (pslverr)
  );

  // COVER POINTS
  int slow_pulses;
  int fast_pulses;

  always @(negedge clk) begin
    slow_pulses = 0;
    fast_pulses = 0;
    for (int d = 0; d < NDOM; d++) begin
      slow_pulses += monitor.capture_slow_pulses[d];
      fast_pulses += monitor.capture_fast_pulses[d];
    end
  end

  gd_occ_tb_cover #(
      .NDOM(NDOM)
  ) cover_points (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .test_mode      (test_mode),
      .occ_capture_req(occ_capture_req),
      .occ_capture_ack(occ_capture_ack),
      .busy           (dut.status_busy),
      .held           (dut.status_held),
      .ev_lost        (dut.ev_lost),
      .ev_mission     (dut.ev_mission),
      .ev_withdrawn   (dut.ev_withdrawn),
      .ev_shift       (dut.ev_shift),
      .ev_mode        (dut.ev_mode),
      .stagger        (monitor.ctrl_prev[OCC_CTRL_STAGGER]),
      .chain          (monitor.ctrl_prev[OCC_CTRL_CHAIN]),
      .slow_pulses    (slow_pulses),
      .fast_pulses    (fast_pulses)
  );

  // RESULT
  string test_name;
  string run_name;
  string case_folder;
  int    failures = 0;
  string first_failure = "";
  int    watchdog_limit = RUN_LIMIT;

  function automatic void fail(input string text);
    failures++;
    if (failures == 1) first_failure = text;
    if (failures <= REPORT_LIMIT) $display("ERROR tb: %s (cycle %0d)", text, cycle);
  endfunction

  function automatic void finish_test();
    if (monitor.violations != 0)
      fail($sformatf("%0d clock monitor errors, first: %s", monitor.violations,
                     monitor.first_violation));
    if (apb.errors != 0) fail($sformatf("%0d APB errors", apb.errors));
    if (failures == 0) $display("PASS %s", run_name);
    else $display("FAIL %s: %s", run_name, first_failure);
    $finish;
  endfunction

  // CYCLES
  // Cycle t runs from the rising edge of clk at T_t to the next one.
  int cycle = -1;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk)
    if (cycle == watchdog_limit) begin
      fail($sformatf("simulation watchdog after %0d cycles", watchdog_limit));
      finish_test();
    end

  function automatic longint cycle_time(input int at);
    return CLK_FIRST + CLK_PERIOD * longint'(at);
  endfunction

  function automatic int time_cycle(input longint at);
    if (at < CLK_FIRST) return -1;
    return int'((at - CLK_FIRST) / CLK_PERIOD);
  endfunction

  function automatic int now_cycle();
    return time_cycle($time);
  endfunction

  // Returns right after the edge that begins cycle target, where inputs for
  // that cycle are driven with non-blocking assignments, at once when the
  // caller is already there. Waits are by time, because the cycle counter
  // moves in the same time step as the edge.
  task automatic to_cycle(input int target);
    longint at;
    at = cycle_time(target);
    if ($time > at) begin
      fail($sformatf("cycle %0d already passed", target));
      return;
    end
    if ($time == at) return;
    if ($time < at - 1) #(at - 1 - $time);
    @(posedge clk);
  endtask

  // Returns in the middle of cycle target.
  task automatic at_negedge_of(input int target);
    longint at;
    at = cycle_time(target) + CLK_PERIOD / 2;
    if ($time > at) begin
      fail($sformatf("cycle %0d already passed", target));
      return;
    end
    if ($time == at) return;
    if ($time < at - 1) #(at - 1 - $time);
    @(negedge clk);
  endtask

  function automatic void arm_checks();
    monitor.arm();
    $asserton;
  endfunction

  // OUTPUT TRACE
  // Sampled in the middle of each cycle, indexed by cycle.
  logic            ack_at [TRACE_DEPTH];
  logic [NDOM-1:0] scan_at[TRACE_DEPTH];
  logic            so_at  [TRACE_DEPTH];
  logic            irq_at [TRACE_DEPTH];

  always @(negedge clk)
    if (cycle >= 0 && cycle < TRACE_DEPTH) begin
      ack_at[cycle] = occ_capture_ack;
      scan_at[cycle] = dom_scan_en;
      so_at[cycle] = occ_cond_so;
      irq_at[cycle] = irq;
    end

`include "gd_occ_tb_player.svh"
`include "tb_occ_tests.svh"

  // TEST SELECTION
  // The bound checkers start once the power-on reset has filled the
  // synchronizers, as the monitor does.
  initial begin
    $assertoff;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
    if (!$value$plusargs("case=%s", case_folder)) case_folder = "";
    run_test(test_name);
    finish_test();
  end

endmodule
