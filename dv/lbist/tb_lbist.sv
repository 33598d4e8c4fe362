module tb_lbist #(
    parameter integer M = 9
);

`include "gd_lb_params.vh"

  localparam integer NCH = LB_NCH;
  localparam integer MAX_SHIFTS = 1 << 18;
  localparam integer MAX_REQUESTS = 1 << 16;
  localparam integer MAX_EVENTS = 1024;
  localparam integer MAX_PROBES = 16;
  localparam integer MAX_TRACE = 1 << 14;
  localparam integer RUN_LIMIT = 8_000_000;  // clocks of one simulation
  localparam integer REPORT_LIMIT = 10;

  localparam logic [31:0] ID_VALUE = (32'(NCH) << 16) | (32'(M) << 8) | 32'(LB_VERSION);
  localparam logic [31:0] CFG0_RESET = 32'(NCH);
  localparam logic [31:0] CFG1_RESET = 32'd64 << 16;

  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] CTRL_STOP = 32'h4;
  localparam logic [31:0] CTRL_DONE_IRQ = 32'h100;

  localparam logic [31:0] RESULT_STARTED = 32'h1;
  localparam logic [31:0] RESULT_DONE = 32'h2;
  localparam logic [31:0] RESULT_PASS = 32'h4;

  localparam logic [31:0] ERR_PROGRAM = 32'h1;
  localparam logic [31:0] ERR_TIMEOUT = 32'h2;
  localparam logic [31:0] ERR_CLOCK = 32'h4;
  localparam logic [31:0] ERR_ABORTED = 32'h8;

  localparam int OCC_ANSWER = 0;
  localparam int OCC_SILENT = 1;
  localparam int OCC_STUCK = 2;

  typedef logic [NCH-1:0] word_t;

  // CLOCK AND RESETS
  logic clk;
  logic rst_n;
  logic presetn;
  logic occ_rst_n;
  int   cycle;
  bit   powered;  // outputs must be known from here on

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    presetn = 1'b0;
    occ_rst_n = 1'b0;
    cycle = 0;
    powered = 1'b0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PINS
  word_t       lb_scan_in;
  word_t       lb_scan_out;
  logic        lb_shift_en;
  logic        lb_chain_sel;
  logic        lb_req_sel;
  logic        lb_capture_req;
  logic        lb_capture_ack;
  logic        capture_pulse;
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  gd_lbist #(
      .M(M)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .lb_scan_in    (lb_scan_in),
      .lb_shift_en   (lb_shift_en),
      .lb_scan_out   (lb_scan_out),
      .lb_chain_sel  (lb_chain_sel),
      .lb_req_sel    (lb_req_sel),
      .lb_capture_req(lb_capture_req),
      .lb_capture_ack(lb_capture_ack),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  gd_tb_apb apb (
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

  gd_lb_tb_occ occ (
      .clk            (clk),
      .occ_rst_n      (occ_rst_n),
      .occ_capture_req(lb_capture_req),
      .occ_capture_ack(lb_capture_ack),
      .capture_pulse  (capture_pulse)
  );

  gd_lb_tb_chains #(
      .M(M)
  ) chains (
      .clk          (clk),
      .checked      (powered),
      .shift_en     (lb_shift_en),
      .scan_in      (lb_scan_in),
      .capture_pulse(capture_pulse),
      .capture_req  (lb_capture_req),
      .capture_ack  (lb_capture_ack),
      .scan_out     (lb_scan_out)
  );

  // RESULT
  string test_name;
  string run_name;
  int    failures;
  string first_failure;

  initial begin
    failures = 0;
    first_failure = "";
  end

  function automatic void fail(input string text);
    failures++;
    if (failures == 1) first_failure = text;
    if (failures <= REPORT_LIMIT) $display("ERROR tb: %s (cycle %0d)", text, cycle);
  endfunction

  function automatic void finish_test();
    if (occ.violations != 0) fail($sformatf("%0d clock-controller model errors", occ.violations));
    if (chains.violations != 0) fail($sformatf("%0d chain model errors", chains.violations));
    if (failures == 0) $display("PASS %s", run_name);
    else $display("FAIL %s: %s", run_name, first_failure);
    $finish;
  endfunction

  int watchdog_limit;  // raised by tests that run longer than RUN_LIMIT

  initial watchdog_limit = RUN_LIMIT;

  always @(posedge clk)
    if (cycle == watchdog_limit) begin
      fail($sformatf("simulation watchdog after %0d clocks", watchdog_limit));
      finish_test();
    end

  // CYCLE TIMING
  // While the clock is low the cycle counter is settled, so every wait starts there.
  task automatic to_cycle(input int target);
    if (clk !== 1'b0) @(negedge clk);
    if (cycle >= target) begin
      fail($sformatf("cycle %0d already passed", target));
      return;
    end
    while (cycle != target - 1) @(negedge clk);
    @(posedge clk);
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Waits by time rather than clock by clock, and returns in the low half of a
  // cycle a few clocks before target.
  task automatic skip_to(input int target);
    if (clk !== 1'b0) @(negedge clk);
    if (target - 4 > cycle) #(10 * (target - 4 - cycle) + 1);
  endtask

  // APB
  // One process owns the bus, so the transfer is expanded once. A request
  // names its access cycle (0 for the next free one, -1 for the cycle after
  // the edge at which the previous transfer returned).
  bit          apb_owned;  // a caller waits for its transfer
  bit          apb_request;
  bit          apb_done;
  int          apb_when;
  bit          apb_write;
  logic [11:0] apb_address;
  logic [31:0] apb_data;
  logic [ 3:0] apb_strobe;
  logic [31:0] apb_read;
  bit          apb_error;
  int          apb_access;

  initial begin
    apb_owned = 1'b0;
    apb_request = 1'b0;
    apb_done = 1'b0;
    apb_access = 0;
    forever begin
      wait (apb_request);
      if (apb_when > 0) begin
        to_cycle(apb_when - 1);
        apb_access = apb_when;
      end else if (apb_when == 0) begin
        @(negedge clk);
        apb_access = cycle + 2;
        @(posedge clk);
      end else begin
        apb_access = apb_access + 2;
      end
      apb.transfer(apb_write, apb_address, apb_data, apb_strobe, apb_read, apb_error);
      apb_request = 1'b0;
      apb_done = 1'b1;
    end
  end

  task automatic apb_call(input int when, input bit write, input logic [11:0] address,
                          input logic [31:0] data, input logic [3:0] strobe,
                          output logic [31:0] read_data, output bit error, output int access);
    wait (!apb_owned);
    apb_owned = 1'b1;
    apb_when = when;
    apb_write = write;
    apb_address = address;
    apb_data = write ? data : 32'h0;
    apb_strobe = write ? strobe : 4'h0;
    apb_done = 1'b0;
    apb_request = 1'b1;
    wait (apb_done);
    read_data = apb_read;
    error = apb_error;
    access = apb_access;
    apb_owned = 1'b0;
  endtask

  task automatic apb_at(input int access, input bit write, input logic [11:0] address,
                        input logic [31:0] data, output logic [31:0] read_data,
                        output bit error);
    int unused;
    apb_call(access, write, address, data, 4'hF, read_data, error, unused);
  endtask

  // Back to back with the transfer that just returned.
  task automatic apb_now(input bit write, input logic [11:0] address, input logic [31:0] data,
                         output logic [31:0] read_data, output bit error);
    int unused;
    apb_call(-1, write, address, data, 4'hF, read_data, error, unused);
  endtask

  task automatic apb_next(input bit write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output bit error, output int access);
    apb_call(0, write, address, data, strobe, read_data, error, access);
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data,
                           input bit refused, input string what);
    logic [31:0] unused;
    bit error;
    int access;
    apb_next(1'b1, address, data, 4'hF, unused, error, access);
    if (error !== refused)
      fail($sformatf("%s: write 0x%03x = 0x%08x in cycle %0d, pslverr %0d, expected %0d", what,
                     address, data, access, error, refused));
  endtask

  task automatic reg_write_strobe(input logic [11:0] address, input logic [31:0] data,
                                  input logic [3:0] strobe, input string what);
    logic [31:0] unused;
    bit error;
    int access;
    apb_next(1'b1, address, data, strobe, unused, error, access);
    if (error !== 1'b0) fail($sformatf("%s: strobed write 0x%03x refused", what, address));
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data,
                          output bit error);
    int access;
    apb_next(1'b0, address, 32'h0, 4'h0, data, error, access);
  endtask

  task automatic reg_expect(input logic [11:0] address, input logic [31:0] expected,
                            input bit refused, input string what);
    logic [31:0] data;
    bit error;
    int access;
    apb_next(1'b0, address, 32'h0, 4'h0, data, error, access);
    if (error !== refused || data !== expected)
      fail($sformatf("%s: read 0x%03x in cycle %0d gave 0x%08x pslverr %0d, expected 0x%08x %0d",
                     what, address, access, data, error, expected, refused));
  endtask

  // STATUS[16] is lb_req_sel in the access cycle.
  task automatic expect_status(input logic [15:0] expected, input string what);
    logic [31:0] data;
    bit error;
    int access;
    apb_next(1'b0, LB_REG_STATUS, 32'h0, 4'h0, data, error, access);
    @(negedge clk);
    if (error || data !== {15'h0, req_sel_seen[access%64], expected})
      fail($sformatf("%s: STATUS 0x%08x pslverr %0d in cycle %0d, expected 0x%04x, lb_req_sel %b",
                     what, data, error, access, expected, req_sel_seen[access%64]));
  endtask

  // RESET PINS
  // Pins change at a rising edge, so a pin driven low at the edge that begins
  // cycle p holds the logic behind it in reset from cycle p + 3.
  task automatic power_up();
    @(posedge clk);
    powered   <= 1'b0;
    rst_n     <= 1'b0;
    presetn   <= 1'b0;
    occ_rst_n <= 1'b0;
    idle_cycles(4);

    // The synchronized resets are undefined until the pins have been low for
    // three clocks, so the bound checkers are switched on only from here.
    $asserton;
    idle_cycles(1);
    rst_n     <= 1'b1;
    presetn   <= 1'b1;
    occ_rst_n <= 1'b1;
    idle_cycles(LB_RST_STAGES);
    powered <= 1'b1;
    idle_cycles(2);
  endtask

  // Drives the pin low in cycles first to first + length - 1.
  task automatic pulse_rst(input int first, input int length);
    to_cycle(first);
    rst_n <= 1'b0;
    idle_cycles(length);
    rst_n <= 1'b1;
  endtask

  task automatic pulse_presetn(input int first, input int length);
    to_cycle(first);
    presetn <= 1'b0;
    idle_cycles(length);
    presetn <= 1'b1;
  endtask

  task automatic reset_occ();
    @(posedge clk);
    occ_rst_n <= 1'b0;
    @(posedge clk);
    occ_rst_n <= 1'b1;
  endtask

  // RUN STATE
  bit checking;
  bit count_only;  // shifts and requests are counted, not compared with the lists
  bit find_base;
  logic monitor_req_prev;
  int start_cycle;
  int base;
  int cut;  // no shift expected from this cycle on
  int request_cut;  // no request rise expected from this cycle on
  int shift_index;
  int request_index;
  bit ended;
  int end_cycle;

  initial begin
    checking = 1'b0;
    count_only = 1'b0;
    find_base = 1'b0;
    monitor_req_prev = 1'b0;
    cut = RUN_LIMIT;
    request_cut = RUN_LIMIT;
  end

  // PORT RULES
  // The handshake is followed at the ports: ack_sync is the acknowledge of two
  // cycles before, and a release is pending from the first cycle after the
  // request drops to the first cycle with ack_sync low.
  logic [3:0] rst_pins;  // [k] is the pin in cycle t - 1 - k
  logic [3:0] preset_pins;
  logic [2:0] ack_hist;  // [k] is the acknowledge in cycle t - 1 - k
  logic       req_prev;
  logic       sel_prev;
  bit         pending;
  bit         idle_prev;
  bit         hs_idle;  // handshake idle in the cycle that just ended
  int         hs_reset_age;
  logic       req_sel_seen[64];  // by cycle, for STATUS[16]

  initial begin
    rst_pins = '0;
    preset_pins = '0;
    ack_hist = '0;
    req_prev = 1'b0;
    sel_prev = 1'b0;
    pending = 1'b0;
    idle_prev = 1'b1;
    hs_idle = 1'b1;
    hs_reset_age = 0;
  end

  function automatic bit ctrl_in_reset();
    return rst_pins[2] == 1'b0;
  endfunction

  function automatic bit regs_in_reset();
    return preset_pins[2] == 1'b0;
  endfunction

  always @(posedge clk) begin
    logic ack_sync;
    bit pending_now;
    bit exempt;
    ack_sync = ack_hist[1];
    if (ctrl_in_reset() && regs_in_reset()) hs_reset_age = 0;
    else if (hs_reset_age < 1000) hs_reset_age++;
    exempt = hs_reset_age < 4;
    pending_now = (req_prev === 1'b1 && lb_capture_req === 1'b0) || (pending && ack_hist[2]);
    if (exempt) pending_now = 1'b0;

    if (powered) begin
      if ($isunknown({lb_chain_sel, lb_req_sel, lb_shift_en, lb_capture_req, irq, pready}))
        fail($sformatf("unknown output: chain_sel %b req_sel %b shift_en %b req %b irq %b",
                       lb_chain_sel, lb_req_sel, lb_shift_en, lb_capture_req, irq));
      if (lb_shift_en === 1'b1 && $isunknown(lb_scan_in)) fail("lb_scan_in unknown in a shift");
      if (lb_shift_en === 1'b1 && lb_chain_sel !== 1'b1) fail("lb_shift_en high without lb_chain_sel");
      if (lb_chain_sel === 1'b1 && lb_req_sel !== 1'b1) fail("lb_chain_sel high without lb_req_sel");
      if (lb_capture_req === 1'b1 && lb_req_sel !== 1'b1)
        fail("lb_capture_req high without lb_req_sel");
      if (!exempt && lb_req_sel !== (lb_chain_sel | lb_capture_req | pending_now))
        fail($sformatf("lb_req_sel %b with chain_sel %b, request %b, release pending %0d",
                       lb_req_sel, lb_chain_sel, lb_capture_req, pending_now));

      if (!exempt && req_prev === 1'b1 && lb_capture_req === 1'b0 && ack_hist[2] !== 1'b1)
        fail("lb_capture_req fell before the synchronized acknowledge rose");
      if (req_prev === 1'b0 && lb_capture_req === 1'b1 && !idle_prev)
        fail("capture begun while the handshake was busy");

      if (ctrl_in_reset() && (lb_chain_sel !== 1'b0 || lb_shift_en !== 1'b0 || lb_scan_in !== '0))
        fail("chain outputs not low during the controller reset");

      // The interrupt flop is reset with the registers, and IRQ_STATUS is 0 in
      // the last reset cycle, so irq is low in the reset and the cycle after.
      if ((regs_in_reset() || preset_pins[3] === 1'b0) && irq !== 1'b0)
        fail($sformatf("irq %b in a register reset or in the cycle after it", irq));
    end

    req_sel_seen[cycle%64] = lb_req_sel;
    hs_idle = lb_capture_req === 1'b0 && !pending_now && ack_sync !== 1'b1;
    if (checking && find_base && cycle >= start_cycle + 1 && hs_idle) begin
      base = cycle - 1;
      find_base = 1'b0;
    end
    idle_prev = hs_idle;
    pending = pending_now;
    ack_hist = {ack_hist[1:0], lb_capture_ack};
    req_prev = lb_capture_req;
    rst_pins = {rst_pins[2:0], rst_n};
    preset_pins = {preset_pins[2:0], presetn};
  end

  // CASE FILES
  logic [ 31:0] setup_mem     [16];
  logic [255:0] program_mem   [256];
  logic [543:0] shift_mem     [MAX_SHIFTS];
  logic [ 31:0] request_mem   [MAX_REQUESTS];
  logic [ 31:0] result_mem    [16];
  logic [255:0] event_mem     [MAX_EVENTS];
  logic [ 63:0] probe_mem     [MAX_PROBES];
  logic [ 95:0] trace_mem     [MAX_TRACE];  // cycle, STATUS[15:0], PATTERN
  string        case_folder;
  string        cases_root;
  int           shift_total;
  int           request_total;
  int           event_total;  // -1 without cuts.hex
  int           probe_total;
  int           trace_total;  // -1 without status.hex

  function automatic bit file_exists(input string name);
    int handle;
    handle = $fopen(name, "r");
    if (handle == 0) return 1'b0;
    $fclose(handle);
    return 1'b1;
  endfunction

  function automatic int count_lines(input string name);
    int handle;
    int lines;
    string text;
    handle = $fopen(name, "r");
    if (handle == 0) return -1;
    lines = 0;
    while ($fgets(text, handle) > 0) if (text.len() > 1 || (text.len() == 1 && text[0] != "\n")) lines++;
    $fclose(handle);
    return lines;
  endfunction

  function automatic bit load_case(input string folder);
    string names[6];
    int lines;
    names = '{"setup.hex", "program.hex", "faults.hex", "shifts.hex", "requests.hex", "result.hex"};
    foreach (names[i])
      if (!file_exists({folder, "/", names[i]})) begin
        fail($sformatf("%s/%s missing", folder, names[i]));
        return 1'b0;
      end
    foreach (setup_mem[i]) setup_mem[i] = '0;
    foreach (result_mem[i]) result_mem[i] = '0;
    $readmemh({folder, "/setup.hex"}, setup_mem, 0, 13);
    $readmemh({folder, "/program.hex"}, program_mem, 0, 255);
    $readmemh({folder, "/result.hex"}, result_mem, 0, 9);
    shift_total = int'(result_mem[8]);
    request_total = int'(result_mem[9]);
    if (shift_total > MAX_SHIFTS || request_total > MAX_REQUESTS) begin
      fail($sformatf("%s: %0d shifts and %0d requests exceed the testbench", folder, shift_total,
                     request_total));
      return 1'b0;
    end
    lines = count_lines({folder, "/shifts.hex"});
    if (lines != shift_total) begin
      fail($sformatf("%s: shifts.hex has %0d lines, result.hex says %0d", folder, lines, shift_total));
      return 1'b0;
    end
    lines = count_lines({folder, "/requests.hex"});
    if (lines != request_total) begin
      fail($sformatf("%s: requests.hex has %0d lines, result.hex says %0d", folder, lines,
                     request_total));
      return 1'b0;
    end
    event_total = count_lines({folder, "/cuts.hex"});
    if (event_total > MAX_EVENTS) begin
      fail($sformatf("%s: %0d events exceed the testbench", folder, event_total));
      return 1'b0;
    end
    if (event_total > 0) $readmemh({folder, "/cuts.hex"}, event_mem, 0, event_total - 1);
    probe_total = count_lines({folder, "/probes.hex"});
    if (probe_total > MAX_PROBES) begin
      fail($sformatf("%s: %0d probes exceed the testbench", folder, probe_total));
      return 1'b0;
    end
    if (probe_total > 0) $readmemh({folder, "/probes.hex"}, probe_mem, 0, probe_total - 1);
    trace_total = count_lines({folder, "/status.hex"});
    if (trace_total > MAX_TRACE) begin
      fail($sformatf("%s: %0d traced cycles exceed the testbench", folder, trace_total));
      return 1'b0;
    end
    if (trace_total > 0) $readmemh({folder, "/status.hex"}, trace_mem, 0, trace_total - 1);
    if (shift_total > 0) $readmemh({folder, "/shifts.hex"}, shift_mem, 0, shift_total - 1);
    if (request_total > 0) $readmemh({folder, "/requests.hex"}, request_mem, 0, request_total - 1);
    if (chains.load_faults({folder, "/faults.hex"}) < 0) begin
      fail($sformatf("%s/faults.hex unreadable", folder));
      return 1'b0;
    end
    if (int'(setup_mem[0]) < LB_N_MIN || int'(setup_mem[0]) > NCH || setup_mem[12] > 256) begin
      fail($sformatf("%s: setup.hex does not fit the build (N %0d, %0d words)", folder,
                     setup_mem[0], setup_mem[12]));
      return 1'b0;
    end
    case_folder = folder;
    return 1'b1;
  endfunction

  function automatic int case_n();
    return int'(setup_mem[0]);
  endfunction
  function automatic int case_l();
    return int'(setup_mem[1]);
  endfunction
  function automatic int case_latency();
    return int'(setup_mem[7]);
  endfunction
  function automatic int shift_cycle(input int index);
    return int'(shift_mem[index][543:512]);
  endfunction

  // RUN MONITOR
  // Every shift and request rise is compared with the case files from cycle
  // base. With find_base set, base is taken from the first cycle after the
  // start in which the handshake is idle, for starts that meet an open handshake.
  function automatic void arm(input int t0, input bit search);
    checking = 1'b1;
    count_only = 1'b0;
    find_base = search;
    start_cycle = t0;
    base = t0;
    cut = RUN_LIMIT;
    request_cut = RUN_LIMIT;
    shift_index = 0;
    request_index = 0;
    ended = 1'b0;
    end_cycle = -1;
  endfunction

  always @(posedge clk) begin
    if (checking) begin
      if (cycle == start_cycle + 1 && lb_chain_sel !== 1'b1)
        fail($sformatf("lb_chain_sel low in cycle t0 + 1 = %0d", cycle));
      if (!ended && sel_prev === 1'b1 && lb_chain_sel === 1'b0 && cycle > start_cycle + 1) begin
        ended = 1'b1;
        end_cycle = cycle - 1;
      end

      if (count_only) begin
        if (lb_shift_en === 1'b1) shift_index++;
        if (req_rise_seen()) request_index++;
      end else if (lb_shift_en === 1'b1) begin
        if (cycle >= cut) fail($sformatf("shift in cycle %0d after the cut at %0d", cycle, cut));
        else if (shift_index >= shift_total)
          fail($sformatf("shift in cycle %0d (t0 + %0d) beyond the %0d listed", cycle,
                         cycle - base, shift_total));
        else begin
          word_t expected;
          expected = shift_mem[shift_index][NCH-1:0];
          if (cycle != base + shift_cycle(shift_index))
            fail($sformatf("shift %0d in cycle t0 + %0d, expected t0 + %0d", shift_index,
                           cycle - base, shift_cycle(shift_index)));
          else if (lb_scan_in !== expected)
            fail($sformatf("shift %0d (t0 + %0d): lb_scan_in differs in %0d bits", shift_index,
                           cycle - base, $countones(lb_scan_in ^ expected)));
          shift_index++;
        end
      end

      if (!count_only && req_rise_seen()) begin
        if (cycle >= request_cut) fail($sformatf("request rise in cycle %0d after the cut", cycle));
        else if (request_index >= request_total)
          fail($sformatf("request rise in t0 + %0d beyond the %0d listed", cycle - base,
                         request_total));
        else begin
          if (cycle != base + int'(request_mem[request_index]))
            fail($sformatf("request %0d rose in t0 + %0d, expected t0 + %0d", request_index,
                           cycle - base, request_mem[request_index]));
          request_index++;
        end
      end
    end
    sel_prev = lb_chain_sel;
    monitor_req_prev = lb_capture_req;
  end

  function automatic bit req_rise_seen();
    return monitor_req_prev === 1'b0 && lb_capture_req === 1'b1;
  endfunction

  // Number of listed shifts or requests before an absolute cycle.
  function automatic int shifts_before(input int limit);
    int count;
    count = 0;
    for (int i = 0; i < shift_total; i++) if (base + shift_cycle(i) < limit) count++;
    return count;
  endfunction

  function automatic int requests_before(input int limit);
    int count;
    count = 0;
    for (int i = 0; i < request_total; i++) if (base + int'(request_mem[i]) < limit) count++;
    return count;
  endfunction

  // Checks the prefix of a run cut at an absolute cycle.
  function automatic void check_prefix(input string what);
    int shifts_expected;
    int requests_expected;
    shifts_expected = shifts_before(cut);
    requests_expected = requests_before(request_cut);
    if (shift_index != shifts_expected)
      fail($sformatf("%s: %0d shifts before cycle %0d, expected %0d", what, shift_index, cut,
                     shifts_expected));
    if (request_index != requests_expected)
      fail($sformatf("%s: %0d request rises before cycle %0d, expected %0d", what, request_index,
                     request_cut, requests_expected));
  endfunction

  // CASE RUN
  task automatic load_program(input int words);
    reg_write(LB_REG_PROG_ADDR, 32'h0, 1'b0, "program address");
    for (int w = 0; w < words; w++) begin
      for (int i = 0; i < LB_STAGE_WORDS; i++)
        reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), program_mem[w][32*i+:32], 1'b0, "program data");
      reg_write(LB_REG_PROG_CMD, 32'h5, 1'b0, "program write");
    end
  endtask

  function automatic logic [31:0] cfg0_value();
    return (setup_mem[1] - 32'd1) << 16 | setup_mem[0];
  endfunction

  function automatic logic [31:0] cfg1_value();
    return setup_mem[3] << 16 | setup_mem[4] << 8 | (setup_mem[2] - 32'd1);
  endfunction

  // Loads, configures and starts the loaded case. The start's access cycle is t0.
  task automatic case_start(input bit with_reset, input bit search, output int t0);
    logic [31:0] unused;
    bit error;
    chains.set_geometry(case_l(), case_n());
    void'($urandom(setup_mem[11]));
    occ.latency = case_latency();
    occ.mode = int'(setup_mem[6]);
    if (with_reset) power_up();
    reg_write(LB_REG_ERR, 32'hF, 1'b0, "clear ERR");
    load_program(int'(setup_mem[12]));
    reg_write(LB_REG_CFG0, cfg0_value(), 1'b0, "CFG0");
    reg_write(LB_REG_CFG1, cfg1_value(), 1'b0, "CFG1");

    @(negedge clk);
    t0 = cycle + 3;
    arm(t0, search);
    apb_at(t0, 1'b1, LB_REG_CTRL, setup_mem[13] | CTRL_START, unused, error);
    if (error) fail($sformatf("start refused in cycle %0d", t0));

    if (setup_mem[10] != 0) begin
      if (setup_mem[10] < 2) fail("an abort in cycle t0 + 1 cannot follow the start write");
      else
        fork
          begin
            logic [31:0] ignored;
            bit abort_error;
            apb_at(t0 + int'(setup_mem[10]), 1'b1, LB_REG_CTRL,
                   (setup_mem[13] & ~CTRL_START) | CTRL_ABORT, ignored, abort_error);
            if (abort_error) fail("abort write refused");
          end
        join_none
    end
  endtask

  task automatic wait_end(input int limit);
    while (!ended && cycle < limit) @(negedge clk);
    if (!ended) fail($sformatf("run not ended by cycle %0d (t0 + %0d)", limit, limit - base));
  endtask

  // Registers after the end, against result.hex.
  task automatic check_results(input string what);
    logic [31:0] value[8];
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [31:0] ctrl;
    logic [11:0] address[7];
    bit error;
    address = '{LB_REG_RESULT, LB_REG_FAILS, LB_REG_FIRST_SIG0, LB_REG_FIRST_SIG1,
                LB_REG_LAST_SIG0, LB_REG_LAST_SIG1, LB_REG_ERR};
    for (int i = 0; i < 7; i++) begin
      reg_read(address[i], value[i], error);
      if (error) fail($sformatf("%s: read 0x%03x refused", what, address[i]));
    end
    if (setup_mem[9] == 0) begin
      string labels[7];
      labels = '{"RESULT", "FAILS", "FIRST_SIG0", "FIRST_SIG1", "LAST_SIG0", "LAST_SIG1", "ERR"};
      for (int i = 0; i < 7; i++)
        if (value[i] !== result_mem[i+1])
          fail($sformatf("%s: %s 0x%08x, expected 0x%08x", what, labels[i], value[i],
                         result_mem[i+1]));
    end else begin
      if (value[0][1] !== 1'b1 || value[0][2] !== 1'b0 || value[1][8:0] == 0)
        fail($sformatf("%s: RESULT 0x%08x FAILS 0x%08x, expected a done run that failed", what,
                       value[0], value[1]));
    end

    // The phase number keeps its value after the end, one below phases run
    // when the run ended at a compare.
    reg_read(LB_REG_STATUS, status, error);
    if (error || status[3:0] !== 4'h0 || status[31:17] !== '0 ||
        status[15:8] > value[0][24:16] || status[15:8] + 1 < value[0][24:16])
      fail($sformatf("%s: STATUS 0x%08x after the end with RESULT 0x%08x", what, status, value[0]));
    reg_read(LB_REG_CTRL, ctrl, error);
    reg_read(LB_REG_IRQ_STATUS, irq_status, error);
    if (irq_status !== {27'h0, value[6][3:0] & ctrl[12:9], value[0][1] & ctrl[8]})
      fail($sformatf("%s: IRQ_STATUS 0x%08x with CTRL 0x%08x ERR 0x%08x RESULT 0x%08x", what,
                     irq_status, ctrl, value[6], value[0]));
  endtask

  // RESULTS OF A RUN CUT BY THE CONTROLLER RESET
  // cuts.hex lists the registers after every compare and after the first
  // timeout. A reset whose first cycle is t0 + first finds those of the last
  // event before it, or the final results if the run had already ended.
  function automatic void cut_expected(input int first, output logic [31:0] values[7]);
    values = '{RESULT_STARTED, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0};
    if (first - 1 >= int'(result_mem[0])) begin
      for (int i = 0; i < 7; i++) values[i] = result_mem[i+1];
      return;
    end
    for (int e = 0; e < event_total; e++)
      if (int'(event_mem[e][255:224]) < first)
        for (int i = 0; i < 7; i++) values[i] = event_mem[e][223-32*i-:32];
  endfunction

  task automatic expect_cut_results(input int first, input string what);
    logic [31:0] expected[7];
    logic [11:0] address[7];
    string labels[7];
    if (event_total < 0) begin
      fail($sformatf("%s: %s/cuts.hex missing", what, case_folder));
      return;
    end
    cut_expected(first, expected);
    address = '{LB_REG_RESULT, LB_REG_FAILS, LB_REG_FIRST_SIG0, LB_REG_FIRST_SIG1,
                LB_REG_LAST_SIG0, LB_REG_LAST_SIG1, LB_REG_ERR};
    labels = '{"RESULT", "FAILS", "FIRST_SIG0", "FIRST_SIG1", "LAST_SIG0", "LAST_SIG1", "ERR"};
    for (int i = 0; i < 7; i++) reg_expect(address[i], expected[i], 1'b0, {what, ", ", labels[i]});
  endtask

  task automatic case_finish(input string what);
    bit exact;
    exact = setup_mem[9] == 0;
    wait_end(start_cycle + int'(setup_mem[8]) + (base - start_cycle));
    if (!ended) return;
    if (exact && end_cycle - base != int'(result_mem[0]))
      fail($sformatf("%s: run ended in t0 + %0d, expected t0 + %0d", what, end_cycle - base,
                     result_mem[0]));
    idle_cycles(2);
    check_results(what);
    if (exact || setup_mem[5] == 0) begin
      if (shift_index != shift_total)
        fail($sformatf("%s: %0d shifts, expected %0d", what, shift_index, shift_total));
      if (request_index != request_total)
        fail($sformatf("%s: %0d request rises, expected %0d", what, request_index, request_total));
    end
    checking = 1'b0;
  endtask

  task automatic run_case(input bit with_reset, input string what);
    int t0;
    case_start(with_reset, 1'b0, t0);
    case_finish(what);
  endtask

  function automatic bit open_case(input string name);
    return load_case({cases_root, "/", name});
  endfunction

  // Waits until the handshake has been idle for a few clocks.
  task automatic wait_handshake_idle(input int limit);
    int quiet;
    quiet = 0;
    while (quiet < 4 && cycle < limit) begin
      @(negedge clk);
      quiet = hs_idle ? quiet + 1 : 0;
    end
    if (quiet < 4) fail("handshake still busy");
  endtask

`include "tb_lbist_tests.svh"

  // TEST SELECTION
  initial begin
    $assertoff;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
    if (!$value$plusargs("case=%s", case_folder)) case_folder = "";
    if (!$value$plusargs("cases=%s", cases_root)) cases_root = "";
    run_test(test_name);
    finish_test();
  end

endmodule
