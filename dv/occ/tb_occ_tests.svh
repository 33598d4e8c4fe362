  // DIRECTED TEST SETUP
  // Domain clocks of the directed tests, faster, slower and near clk. Edges
  // sit at 5 ps modulo 10, so they never meet a clk edge.
  localparam longint DOMAIN_PERIOD[4] = '{2000, 3600, 1000, 7200};
  localparam longint DOMAIN_FIRST[4] = '{1005, 2315, 645, 3125};
  localparam int DIRECTED_LIMIT = 20_000;
  localparam int POWER_RELEASE = 16;  // cycle in which the power-on resets rise

  localparam logic [31:0] ID_VALUE = (32'(NDOM) << 8) | 32'(OCC_VERSION);
  localparam logic [31:0] DOMAIN_RESET = 32'(ALL_DOMAINS);
  localparam logic [31:0] SETTLE_RESET = 32'h0303;
  localparam logic [31:0] LIMIT_RESET = 32'hff;
  localparam logic [31:0] ERR_MISSION = 32'h10;
  localparam logic [31:0] ERR_SHIFT = 32'h40;
  localparam logic [31:0] ERR_MODE = 32'h80;

  function automatic logic [31:0] cond_reset();
    logic [31:0] value;
    value = 32'h0;
    for (int d = 0; d < NDOM; d++) value[4*d+:4] = OCC_COND_RESET;
    return value;
  endfunction

  function automatic logic [31:0] cond_mask();
    return (32'h1 << (4 * NDOM)) - 1;
  endfunction

  function automatic logic [31:0] status_value(input bit mode, input logic [NDOM-1:0] joining,
                                               input logic [NDOM-1:0] scan);
    return 32'(mode) | (32'(joining) << OCC_STATUS_JOIN) | (32'(scan) << OCC_STATUS_SCAN);
  endfunction

  task automatic power_up(input bit mode);
    watchdog_limit = DIRECTED_LIMIT;
    for (int d = 0; d < NDOM; d++)
      clocks.periodic(d, DOMAIN_PERIOD[d], DOMAIN_FIRST[d], cycle_time(DIRECTED_LIMIT + 10));
    clocks.started = 1'b1;
    test_mode = mode;
    rst_n = 1'b1;
    presetn = 1'b1;
    #1;
    rst_n = 1'b0;
    presetn = 1'b0;
    to_cycle(POWER_RELEASE);
    rst_n <= 1'b1;
    presetn <= 1'b1;
    arm_checks();
  endtask

  // Drives a reset pin low in cycles first to first + length - 1. The domain
  // behind it is in reset from first + 3 to first + length + 2.
  task automatic pulse_reset(input bit control, input bit registers, input int first,
                             input int length);
    to_cycle(first);
    if (control) rst_n <= 1'b0;
    if (registers) presetn <= 1'b0;
    to_cycle(first + length);
    if (control) rst_n <= 1'b1;
    if (registers) presetn <= 1'b1;
  endtask

  task automatic drive_request(input int first, input int last);
    to_cycle(first);
    occ_capture_req <= 1'b1;
    to_cycle(last + 1);
    occ_capture_req <= 1'b0;
  endtask

  // APB
  // The first call starts its setup phase in the next cycle.
  task automatic align();
    to_cycle(now_cycle() + 1);
  endtask

  task automatic reg_expect(input logic [11:0] address, input logic [31:0] expected,
                            input bit refused, input string what);
    align();
    apb.read_expect(address, expected, refused, what);
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data,
                           input bit refused, input string what);
    align();
    apb.write_expect(address, data, 4'hf, refused, what);
  endtask

  task automatic reg_write_strobe(input logic [11:0] address, input logic [31:0] data,
                                  input logic [3:0] strobe, input string what);
    align();
    apb.write_expect(address, data, strobe, 1'b0, what);
  endtask

  // With the access phase in cycle access.
  task automatic expect_at(input int access, input logic [11:0] address,
                           input logic [31:0] expected, input bit refused, input string what);
    to_cycle(access - 1);
    apb.read_expect(address, expected, refused, $sformatf("%s, access in cycle %0d", what, access));
  endtask

  task automatic write_at(input int access, input logic [11:0] address, input logic [31:0] data,
                          input bit refused, input string what);
    to_cycle(access - 1);
    apb.write_expect(address, data, 4'hf, refused,
                     $sformatf("%s, access in cycle %0d", what, access));
  endtask

  // Masked read at an exact access cycle, for STATUS fields.
  task automatic expect_field_at(input int access, input logic [11:0] address,
                                 input logic [31:0] mask, input logic [31:0] expected,
                                 input string what);
    logic [31:0] data;
    bit error;
    to_cycle(access - 1);
    apb.read(address, data, error);
    if (error || (data & mask) !== (expected & mask))
      fail($sformatf("%s: read 0x%03x in cycle %0d gave 0x%08x pslverr %0d, expected 0x%08x under 0x%08x",
                     what, address, access, data, error, expected, mask));
  endtask

  task automatic wait_joined();
    logic [31:0] status;
    bit error;
    for (int poll = 0; poll < 100; poll++) begin
      align();
      apb.read(OCC_ADDR_STATUS, status, error);
      if (!error && status[OCC_STATUS_JOIN+:4] == 4'h0 && status[OCC_STATUS_SCAN+:NDOM] == ALL_DOMAINS)
        return;
    end
    fail($sformatf("domains not in service after the reset, STATUS 0x%08x", status));
  endtask

  // TRACE CHECKS
  // Waits until the trace holds cycle last, and not at all when it already does.
  task automatic trace_ready(input int last);
    if ($time <= cycle_time(last) + CLK_PERIOD / 2) to_cycle(last + 1);
  endtask

  task automatic expect_ack(input int first, input int last, input logic value, input string what);
    trace_ready(last);
    for (int t = first; t <= last; t++)
      if (ack_at[t] !== value) begin
        fail($sformatf("%s: occ_capture_ack %b in cycle %0d, expected %b for cycles %0d to %0d",
                       what, ack_at[t], t, value, first, last));
        return;
      end
  endtask

  task automatic expect_scan(input logic [NDOM-1:0] domains, input int first, input int last,
                             input logic value, input string what);
    trace_ready(last);
    for (int t = first; t <= last; t++)
      for (int d = 0; d < NDOM; d++)
        if (domains[d] && scan_at[t][d] !== value) begin
          fail($sformatf("%s: dom_scan_en[%0d] %b in cycle %0d, expected %b for cycles %0d to %0d",
                         what, d, scan_at[t][d], t, value, first, last));
          return;
        end
  endtask

  task automatic expect_irq(input int at, input logic value, input string what);
    trace_ready(at);
    if (irq_at[at] !== value)
      fail($sformatf("%s: irq %b in cycle %0d, expected %b", what, irq_at[at], at, value));
  endtask

  function automatic bit same_times(input longint first[$], input longint second[$]);
    if (first.size() != second.size()) return 1'b0;
    foreach (first[i]) if (first[i] != second[i]) return 1'b0;
    return 1'b1;
  endfunction

  // The rising edges of dom_clk_out[domain] from T_first to T_last must be
  // exactly the clk edges that begin the listed cycles.
  function automatic void expect_pulses(input int domain, input int first, input int last,
                                        input int edges[$], input string what);
    longint seen[$];
    longint expected[$];
    foreach (edges[i]) expected.push_back(cycle_time(edges[i]));
    foreach (monitor.out_rises[domain][i])
      if (monitor.out_rises[domain][i] >= cycle_time(first) &&
          monitor.out_rises[domain][i] <= cycle_time(last))
        seen.push_back(monitor.out_rises[domain][i]);
    if (!same_times(seen, expected)) begin
      string text;
      text = "";
      foreach (seen[i]) text = {text, $sformatf(" %0d", time_cycle(seen[i]))};
      if (seen.size() == 0) text = " none";
      fail($sformatf("%s: dom_clk_out[%0d] rose %0d times in cycles %0d to %0d, expected %0d, at%s",
                     what, domain, seen.size(), first, last, expected.size(), text));
      foreach (seen[i])
        if (seen[i] % CLK_PERIOD != CLK_FIRST % CLK_PERIOD)
          $display("  edge at %0d ps is not a clk edge", seen[i]);
    end
  endfunction

  // SLOW CAPTURE
  // Every domain in the list is slow and takes part; the rest are disabled.
  // Returns the cycle of the acknowledge. The request is dropped two cycles
  // after it, so c = A + 2. shift_with_request also raises chain_shift_en in q.
  task automatic slow_capture(input int q, input logic [NDOM-1:0] taking, input bit stagger,
                              input int pre, input int post, input logic [31:0] cond,
                              input bit shift_with_request, input string what,
                              output int acknowledge);
    int b;
    int start[NDOM];
    int e;
    int c;
    int next;
    b = q + pre + 1;
    next = b;
    e = b - 1;
    for (int d = 0; d < NDOM; d++) begin
      start[d] = -1;
      if (!taking[d]) continue;
      start[d] = stagger ? next : b;
      next = start[d] + 4;
      if (start[d] + 3 > e) e = start[d] + 3;
    end
    acknowledge = e + post + 1;
    c = acknowledge + 2;

    to_cycle(q);
    occ_capture_req <= 1'b1;
    if (shift_with_request) chain_shift_en <= 1'b1;
    to_cycle(q + 1);
    chain_shift_en <= 1'b0;
    to_cycle(c);
    occ_capture_req <= 1'b0;

    expect_ack(q, acknowledge - 1, 1'b0, {what, ", before A"});
    expect_ack(acknowledge, c, 1'b1, {what, ", A to c"});
    expect_ack(c + 1, c + 2, 1'b0, {what, ", after c"});
    expect_scan(taking, q, q, 1'b1, {what, ", in r"});
    expect_scan(taking, q + 1, acknowledge - 1, 1'b0, {what, ", r + 1 to A - 1"});
    expect_scan(ALL_DOMAINS, acknowledge, c + 2, 1'b1, {what, ", from A"});
    expect_scan(~taking, q, c + 2, 1'b1, {what, ", not taking part"});
    for (int d = 0; d < NDOM; d++) begin
      int edges[$];
      if (taking[d])
        for (int i = 0; i < OCC_SLOTS; i++) if (cond[4*d+i]) edges.push_back(start[d] + i + 1);
      expect_pulses(d, q + 1, c + 2, edges, what);
    end
  endtask

  // TESTS
  task automatic test_reg_reset();
    logic [11:0] unlisted[7];
    logic [11:0] read_only[6];
    logic [11:0] writable[6];
    logic [31:0] width[6];
    logic [31:0] reset_value[6];
    int p;
    power_up(1'b1);
    wait_joined();

    // RESET VALUES
    reg_expect(OCC_ADDR_ID, ID_VALUE, 1'b0, "ID");
    reg_expect(OCC_ADDR_CTRL, 32'h0, 1'b0, "CTRL");
    reg_expect(OCC_ADDR_DOMAIN, DOMAIN_RESET, 1'b0, "DOMAIN");
    reg_expect(OCC_ADDR_COND, cond_reset(), 1'b0, "COND");
    reg_expect(OCC_ADDR_SETTLE, SETTLE_RESET, 1'b0, "SETTLE");
    reg_expect(OCC_ADDR_LIMIT, LIMIT_RESET, 1'b0, "LIMIT");
    reg_expect(OCC_ADDR_STATUS, status_value(1'b1, '0, ALL_DOMAINS), 1'b0, "STATUS");
    reg_expect(OCC_ADDR_ERR, 32'h0, 1'b0, "ERR");
    reg_expect(OCC_ADDR_IRQ_EN, 32'h0, 1'b0, "IRQ_EN");
    reg_expect(OCC_ADDR_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS");
    reg_expect(OCC_ADDR_CAPTURES, 32'h0, 1'b0, "CAPTURES");
    reg_expect(OCC_ADDR_LATENCY, 32'h0, 1'b0, "LATENCY");
    reg_expect(OCC_ADDR_LAST_COND, 32'h0, 1'b0, "LAST_COND");
    reg_expect(12'h001, ID_VALUE, 1'b0, "ID at 0x001");
    reg_expect(12'h003, ID_VALUE, 1'b0, "ID at 0x003");
    reg_expect(12'h00e, cond_reset(), 1'b0, "COND at 0x00e");

    // UNLISTED ADDRESSES
    unlisted = '{12'h034, 12'h038, 12'h03c, 12'h040, 12'h100, 12'h7fc, 12'hffc};
    foreach (unlisted[i]) begin
      reg_expect(unlisted[i], 32'h0, 1'b1, "unlisted read");
      reg_write(unlisted[i], 32'hffff_ffff, 1'b1, "unlisted write");
    end

    // READ-ONLY REGISTERS
    read_only = '{OCC_ADDR_ID, OCC_ADDR_STATUS, OCC_ADDR_IRQ_STATUS, OCC_ADDR_CAPTURES,
                  OCC_ADDR_LATENCY, OCC_ADDR_LAST_COND};
    foreach (read_only[i]) reg_write(read_only[i], 32'hffff_ffff, 1'b1, "read-only write");
    reg_expect(OCC_ADDR_ID, ID_VALUE, 1'b0, "ID after a refused write");
    reg_expect(OCC_ADDR_STATUS, status_value(1'b1, '0, ALL_DOMAINS), 1'b0,
               "STATUS after a refused write");
    reg_expect(OCC_ADDR_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS after a refused write");
    reg_expect(OCC_ADDR_CAPTURES, 32'h0, 1'b0, "CAPTURES after a refused write");
    reg_expect(OCC_ADDR_LATENCY, 32'h0, 1'b0, "LATENCY after a refused write");
    reg_expect(OCC_ADDR_LAST_COND, 32'h0, 1'b0, "LAST_COND after a refused write");

    // WRITABLE FIELDS AND BYTE LANES
    writable = '{OCC_ADDR_CTRL, OCC_ADDR_DOMAIN, OCC_ADDR_COND, OCC_ADDR_SETTLE, OCC_ADDR_LIMIT,
                 OCC_ADDR_IRQ_EN};
    // Every IRQ_EN bit is writable in every build.
    width = '{32'h3, DOMAIN_RESET | (DOMAIN_RESET << OCC_DOMAIN_SLOW), cond_mask(), 32'h0f0f,
              32'hff, 32'hff};
    reset_value = '{32'h0, DOMAIN_RESET, cond_reset(), SETTLE_RESET, LIMIT_RESET, 32'h0};
    foreach (writable[i]) begin
      reg_write(writable[i], 32'hffff_ffff, 1'b0, "write ones");
      reg_expect(writable[i], width[i], 1'b0, "ones read back");
      reg_write(writable[i], 32'h0, 1'b0, "write zeros");
      reg_expect(writable[i], 32'h0, 1'b0, "zeros read back");
      reg_write_strobe(writable[i], 32'hffff_ffff, 4'b0010, "byte lane 1");
      reg_expect(writable[i], width[i] & 32'h0000_ff00, 1'b0, "byte lane 1 read back");
      reg_write_strobe(writable[i], 32'hffff_ffff, 4'b0001, "byte lane 0");
      reg_expect(writable[i], width[i] & 32'h0000_ffff, 1'b0, "byte lanes 0 and 1 read back");
      reg_write(writable[i], 32'hffff_ffff, 1'b0, "write ones again");
    end
    reg_write(OCC_ADDR_ERR, 32'hffff_ffff, 1'b0, "ERR write ones");
    reg_expect(OCC_ADDR_ERR, 32'h0, 1'b0, "ERR after writing ones");
    expect_irq(now_cycle(), 1'b0, "IRQ_EN all set, ERR clear");

    // REGISTER RESET
    // Accesses in the reset are refused and read 0, and every register
    // returns to its reset value.
    align();
    p = now_cycle() + 2;
    fork
      pulse_reset(1'b0, 1'b1, p, 7);
    join_none
    expect_at(p + 3, OCC_ADDR_CTRL, 32'h0, 1'b1, "CTRL in the register reset");
    write_at(p + 6, OCC_ADDR_LIMIT, 32'h12, 1'b1, "LIMIT in the register reset");
    expect_at(p + 9, OCC_ADDR_ID, 32'h0, 1'b1, "ID in the register reset");
    foreach (writable[i])
      reg_expect(writable[i], reset_value[i], 1'b0, "after the register reset");
    reg_expect(OCC_ADDR_ERR, 32'h0, 1'b0, "ERR after the register reset");
  endtask

  task automatic test_err_w1c();
    int q;
    int a;
    power_up(1'b0);
    to_cycle(POWER_RELEASE + 8);
    reg_write(OCC_ADDR_IRQ_EN, 32'hff, 1'b0, "IRQ_EN");

    // EVENT, IRQ AND CLEAR
    align();
    q = now_cycle() + 2;
    fork
      drive_request(q, q + 3);
    join_none
    expect_at(q + 2, OCC_ADDR_ERR, ERR_MISSION, 1'b0, "ERR from r + 2");
    expect_irq(q + 2, 1'b0, "irq in r + 2");
    expect_irq(q + 3, 1'b1, "irq in r + 3");
    reg_expect(OCC_ADDR_IRQ_STATUS, ERR_MISSION, 1'b0, "IRQ_STATUS");
    reg_write(OCC_ADDR_ERR, ~ERR_MISSION, 1'b0, "ERR, other bits");
    reg_expect(OCC_ADDR_ERR, ERR_MISSION, 1'b0, "ERR after clearing other bits");
    reg_write_strobe(OCC_ADDR_ERR, ERR_MISSION, 4'b0000, "ERR, no byte lane");
    reg_expect(OCC_ADDR_ERR, ERR_MISSION, 1'b0, "ERR after a write with no byte lane");
    align();
    a = now_cycle() + 2;
    write_at(a, OCC_ADDR_ERR, ERR_MISSION, 1'b0, "ERR clear");
    expect_at(a + 3, OCC_ADDR_ERR, 32'h0, 1'b0, "ERR after the clear");
    expect_irq(a + 1, 1'b1, "irq in the cycle after the clear");
    expect_irq(a + 2, 1'b0, "irq two cycles after the clear");

    // CLEARS THAT MEET AN EVENT
    // A clear in r or in r + 1, where the event lands, leaves the bit set; a
    // clear in r + 2 removes it.
    for (int offset = 0; offset <= 2; offset++) begin
      align();
      q = now_cycle() + 4;
      fork
        drive_request(q, q + 3);
      join_none
      write_at(q + offset, OCC_ADDR_ERR, ERR_MISSION, 1'b0, "ERR clear near the event");
      expect_at(q + offset + 3, OCC_ADDR_ERR, offset < 2 ? ERR_MISSION : 32'h0, 1'b0,
                $sformatf("ERR after a clear in r + %0d", offset));
      reg_write(OCC_ADDR_ERR, 32'hff, 1'b0, "ERR clear");
    end

    // MODE MISMATCH
    // The mux follows the pin, so the pulses cut at both switches are exempt.
    align();
    q = now_cycle() + 2;
    for (int d = 0; d < NDOM; d++) begin
      monitor.add_skip(d, cycle_time(q) - 1, cycle_time(q) + 1);
      monitor.add_skip(d, cycle_time(q + 8) - 1, cycle_time(q + 8) + 1);
    end
    to_cycle(q);
    test_mode <= 1'b1;
    to_cycle(q + 8);
    test_mode <= 1'b0;
    to_cycle(q + 12);
    reg_expect(OCC_ADDR_ERR, ERR_MODE, 1'b0, "ERR after test_mode differed");
    reg_write(OCC_ADDR_ERR, ERR_MODE, 1'b0, "ERR clear");
    reg_expect(OCC_ADDR_ERR, 32'h0, 1'b0, "ERR after the mismatch ended");
  endtask

  task automatic test_mission();
    int q;
    int k;
    int t0;
    power_up(1'b0);
    to_cycle(POWER_RELEASE + 8);

    // REQUEST
    align();
    q = now_cycle() + 2;
    fork
      drive_request(q, q + 5);
    join_none
    expect_field_at(q + 1, OCC_ADDR_STATUS, 32'h7, 32'h6, "STATUS busy and ack in r + 1");
    expect_at(q + 4, OCC_ADDR_ERR, ERR_MISSION, 1'b0, "ERR after a mission request");
    expect_at(q + 7, OCC_ADDR_CAPTURES, 32'h1, 1'b0, "CAPTURES after a mission request");
    expect_at(q + 10, OCC_ADDR_LATENCY, 32'h1, 1'b0, "LATENCY after a mission request");
    expect_field_at(q + 13, OCC_ADDR_STATUS, 32'h7, 32'h0, "STATUS after c");
    expect_ack(q - 1, q, 1'b0, "mission ack before r + 1");
    expect_ack(q + 1, q + 6, 1'b1, "mission ack from r + 1 to c");
    expect_ack(q + 7, q + 8, 1'b0, "mission ack after c");
    reg_expect(OCC_ADDR_LAST_COND, 32'h0, 1'b0, "LAST_COND after a mission request");

    // APB TRAFFIC
    reg_write(OCC_ADDR_CTRL, 32'h3, 1'b0, "CTRL");
    reg_write(OCC_ADDR_DOMAIN, 32'hf0f, 1'b0, "DOMAIN");
    reg_write(OCC_ADDR_COND, 32'h1234, 1'b0, "COND");
    reg_write(OCC_ADDR_SETTLE, 32'h0102, 1'b0, "SETTLE");
    reg_write(OCC_ADDR_LIMIT, 32'h20, 1'b0, "LIMIT");
    reg_write(OCC_ADDR_ERR, 32'hff, 1'b0, "ERR");
    reg_expect(OCC_ADDR_COND, 32'h1234 & cond_mask(), 1'b0, "COND");

    // CONTROL RESET WITH A REQUEST ACROSS ITS END
    // The request is high from inside the reset, so q = t0 and the ack
    // rises in t0 + 1.
    align();
    k = now_cycle() + 2;
    t0 = k + 19;
    fork
      pulse_reset(1'b1, 1'b0, k, 16);
      drive_request(k + 6, t0 + 4);
    join_none
    expect_at(k + 8, OCC_ADDR_CTRL, 32'h3, 1'b0, "CTRL in the control reset");
    expect_ack(k + 3, t0, 1'b0, "ack in the control reset and in t0");
    expect_ack(t0 + 1, t0 + 5, 1'b1, "ack from t0 + 1");
    expect_ack(t0 + 6, t0 + 7, 1'b0, "ack after the request fell");
    reg_expect(OCC_ADDR_CAPTURES, 32'h2, 1'b0, "CAPTURES after the control reset");
    reg_expect(OCC_ADDR_ERR, ERR_MISSION, 1'b0, "ERR after the control reset");

    // REGISTER RESET WITH A REQUEST INSIDE IT
    // The ack is not delayed, and its count is lost with the reset.
    align();
    k = now_cycle() + 2;
    fork
      pulse_reset(1'b0, 1'b1, k, 16);
      drive_request(k + 6, k + 9);
    join_none
    expect_at(k + 7, OCC_ADDR_ERR, 32'h0, 1'b1, "ERR in the register reset");
    expect_ack(k + 6, k + 6, 1'b0, "ack in r in the register reset");
    expect_ack(k + 7, k + 10, 1'b1, "ack in the register reset");
    expect_ack(k + 11, k + 12, 1'b0, "ack after c in the register reset");
    to_cycle(k + 20);
    reg_expect(OCC_ADDR_CAPTURES, 32'h0, 1'b0, "CAPTURES after the register reset");
    reg_expect(OCC_ADDR_CTRL, 32'h0, 1'b0, "CTRL after the register reset");

    // BOTH RESETS
    align();
    k = now_cycle() + 2;
    fork
      pulse_reset(1'b1, 1'b1, k, 16);
    join_none
    to_cycle(k + 24);
    reg_expect(OCC_ADDR_ID, ID_VALUE, 1'b0, "ID after both resets");
    to_cycle(now_cycle() + 20);

    // EDGE FOR EDGE
    for (int d = 0; d < NDOM; d++) begin
      if (!same_times(monitor.out_rises[d], monitor.in_rises[d]))
        fail($sformatf("dom_clk_out[%0d] has %0d rising edges, dom_clk_in[%0d] %0d", d,
                       monitor.out_rises[d].size(), d, monitor.in_rises[d].size()));
      if (monitor.in_rises[d].size() < 10) fail($sformatf("dom_clk_in[%0d] hardly ran", d));
    end
  endtask

  task automatic test_slow_capture();
    logic [31:0] cond_first;
    logic [31:0] cond_second;
    logic [31:0] cond_third;
    logic [NDOM-1:0] taking;
    int q;
    int acknowledge;
    int expected_latency;
    power_up(1'b1);
    wait_joined();
    cond_first = 32'he1b5 & cond_mask();
    cond_second = 32'h7c3a & cond_mask();
    cond_third = 32'h96d0 & cond_mask();

    // TOGETHER, P = 3, Q = 5
    reg_write(OCC_ADDR_DOMAIN, DOMAIN_RESET | (DOMAIN_RESET << OCC_DOMAIN_SLOW), 1'b0, "DOMAIN");
    reg_write(OCC_ADDR_COND, cond_first, 1'b0, "COND");
    reg_write(OCC_ADDR_SETTLE, 32'h0402, 1'b0, "SETTLE");
    align();
    q = now_cycle() + 3;
    slow_capture(q, ALL_DOMAINS, 1'b0, 3, 5, cond_first, 1'b0, "together capture", acknowledge);
    expected_latency = 3 + 5 + 1 + 4;
    if (acknowledge - q != expected_latency) fail("together latency arithmetic");
    reg_expect(OCC_ADDR_CAPTURES, 32'h1, 1'b0, "CAPTURES after the together capture");
    reg_expect(OCC_ADDR_LATENCY, 32'(expected_latency), 1'b0, "LATENCY of the together capture");
    reg_expect(OCC_ADDR_LAST_COND, cond_first, 1'b0, "LAST_COND of the together capture");
    reg_expect(OCC_ADDR_STATUS, status_value(1'b1, '0, ALL_DOMAINS), 1'b0,
               "STATUS after the together capture");

    // STAGGERED, DOMAIN 1 OUT, P = 1, Q = 2
    // The COND write in r applies from the next capture only.
    taking = ALL_DOMAINS;
    taking[1] = 1'b0;
    reg_write(OCC_ADDR_CTRL, 32'h1, 1'b0, "CTRL staggered");
    reg_write(OCC_ADDR_DOMAIN, 32'(taking) | (DOMAIN_RESET << OCC_DOMAIN_SLOW), 1'b0, "DOMAIN");
    reg_write(OCC_ADDR_COND, cond_second, 1'b0, "COND");
    reg_write(OCC_ADDR_SETTLE, 32'h0100, 1'b0, "SETTLE");
    align();
    q = now_cycle() + 3;
    fork
      write_at(q, OCC_ADDR_COND, cond_third, 1'b0, "COND in r");
    join_none
    slow_capture(q, taking, 1'b1, 1, 2, cond_second, 1'b0, "staggered capture", acknowledge);
    expected_latency = 1 + 2 + 1 + 4 * $countones(taking);
    if (acknowledge - q != expected_latency) fail("staggered latency arithmetic");
    reg_expect(OCC_ADDR_CAPTURES, 32'h2, 1'b0, "CAPTURES after the staggered capture");
    reg_expect(OCC_ADDR_LATENCY, 32'(expected_latency), 1'b0, "LATENCY of the staggered capture");
    reg_expect(OCC_ADDR_LAST_COND, cond_second, 1'b0, "LAST_COND of the staggered capture");

    // TOGETHER AGAIN WITH THE COND WRITTEN IN r
    reg_write(OCC_ADDR_CTRL, 32'h0, 1'b0, "CTRL together");
    reg_write(OCC_ADDR_DOMAIN, DOMAIN_RESET | (DOMAIN_RESET << OCC_DOMAIN_SLOW), 1'b0, "DOMAIN");
    align();
    q = now_cycle() + 3;
    slow_capture(q, ALL_DOMAINS, 1'b0, 1, 2, cond_third, 1'b0, "capture after the COND write in r",
                 acknowledge);
    reg_expect(OCC_ADDR_LAST_COND, cond_third, 1'b0, "LAST_COND of the third capture");
    reg_expect(OCC_ADDR_CAPTURES, 32'h3, 1'b0, "CAPTURES after the third capture");
    reg_expect(OCC_ADDR_ERR, 32'h0, 1'b0, "ERR after three captures");
  endtask

  task automatic test_shift_pulses();
    localparam int SHIFTS = 64;
    logic [OCC_COND_W-1:0] chain;
    logic [OCC_COND_W-1:0] word;
    bit shift[SHIFTS];
    bit data_in[SHIFTS];
    int edges[$];
    int s0;
    int q;
    int acknowledge;
    power_up(1'b1);
    wait_joined();

    // RANDOM SHIFTS
    foreach (shift[i]) begin
      shift[i] = 1'($urandom_range(0, 1));
      data_in[i] = 1'($urandom_range(0, 1));
    end
    align();
    s0 = now_cycle() + 2;
    for (int i = 0; i < SHIFTS; i++) begin
      to_cycle(s0 + i);
      chain_shift_en <= shift[i];
      occ_cond_si <= data_in[i];
      if (shift[i]) edges.push_back(s0 + i + 1);
    end
    to_cycle(s0 + SHIFTS);
    chain_shift_en <= 1'b0;
    at_negedge_of(s0 + SHIFTS + 2);
    for (int d = 0; d < NDOM; d++) expect_pulses(d, s0 - 4, s0 + SHIFTS + 2, edges, "random shifts");
    expect_scan(ALL_DOMAINS, s0 - 2, s0 + SHIFTS + 2, 1'b1, "scan enable in shift");

    // The control reset cleared the chain, and it moves at the end of each
    // shift cycle only.
    chain = '0;
    for (int i = 0; i < SHIFTS; i++) begin
      if (so_at[s0+i] !== chain[0]) begin
        fail($sformatf("occ_cond_so %b in cycle %0d, expected %b", so_at[s0+i], s0 + i, chain[0]));
        break;
      end
      if (shift[i]) chain = {data_in[i], chain[OCC_COND_W-1:1]};
    end

    // CHAIN LOAD AND CAPTURE
    // The word is shifted in bit 0 first, and the request meets a
    // chain_shift_en that must not move the chain.
    word = OCC_COND_W'(32'h5ca7_3e91);
    align();
    s0 = now_cycle() + 2;
    for (int i = 0; i < OCC_COND_W; i++) begin
      to_cycle(s0 + i);
      chain_shift_en <= 1'b1;
      occ_cond_si <= word[i];
    end
    to_cycle(s0 + OCC_COND_W);
    chain_shift_en <= 1'b0;
    occ_cond_si <= 1'b0;
    reg_write(OCC_ADDR_CTRL, 32'h2, 1'b0, "CTRL condition bits from the chain");
    reg_write(OCC_ADDR_DOMAIN, DOMAIN_RESET | (DOMAIN_RESET << OCC_DOMAIN_SLOW), 1'b0, "DOMAIN");
    reg_write(OCC_ADDR_SETTLE, 32'h0, 1'b0, "SETTLE");
    align();
    q = now_cycle() + 3;
    slow_capture(q, ALL_DOMAINS, 1'b0, 1, 1, 32'(word), 1'b1, "capture from the chain", acknowledge);
    for (int t = s0 + OCC_COND_W; t <= acknowledge + 4; t++)
      if (so_at[t] !== word[0]) begin
        fail($sformatf("occ_cond_so %b in cycle %0d after the load, expected %b", so_at[t], t,
                       word[0]));
        break;
      end
    reg_expect(OCC_ADDR_LAST_COND, 32'(word), 1'b0, "LAST_COND from the chain");
    reg_expect(OCC_ADDR_ERR, ERR_SHIFT, 1'b0, "ERR after chain_shift_en with the request");
  endtask

  task automatic test_first_access();
    int p;
    int k;
    int t0;
    power_up(1'b1);
    wait_joined();
    reg_write(OCC_ADDR_LIMIT, 32'h12, 1'b0, "LIMIT");
    reg_write(OCC_ADDR_IRQ_EN, 32'h0f, 1'b0, "IRQ_EN");
    reg_write(OCC_ADDR_CTRL, 32'h1, 1'b0, "CTRL");

    // REGISTER RESET
    // In reset from p + 3 to p + 8.
    align();
    p = now_cycle() + 2;
    fork
      pulse_reset(1'b0, 1'b1, p, 6);
    join_none
    write_at(p + 2, OCC_ADDR_LIMIT, 32'h34, 1'b0, "LIMIT before the register reset");
    expect_at(p + 5, OCC_ADDR_LIMIT, 32'h0, 1'b1, "LIMIT in the register reset");
    expect_at(p + 9, OCC_ADDR_LIMIT, LIMIT_RESET, 1'b0, "LIMIT in the first cycle after");
    reg_expect(OCC_ADDR_IRQ_EN, 32'h0, 1'b0, "IRQ_EN after the register reset");
    reg_expect(OCC_ADDR_CTRL, 32'h0, 1'b0, "CTRL after the register reset");

    align();
    p = now_cycle() + 2;
    fork
      pulse_reset(1'b0, 1'b1, p, 6);
    join_none
    write_at(p + 8, OCC_ADDR_CTRL, 32'h1, 1'b1, "CTRL in the last cycle of the register reset");
    write_at(p + 11, OCC_ADDR_CTRL, 32'h2, 1'b0, "CTRL after the register reset");
    reg_expect(OCC_ADDR_CTRL, 32'h2, 1'b0, "CTRL written after the register reset");
    reg_write(OCC_ADDR_LIMIT, 32'h21, 1'b0, "LIMIT");

    // CONTROL RESET
    // In reset from k + 3 to k + 18, t0 = k + 19.
    align();
    k = now_cycle() + 2;
    t0 = k + 19;
    fork
      pulse_reset(1'b1, 1'b0, k, 16);
    join_none
    expect_field_at(t0 - 1, OCC_ADDR_STATUS, 32'hf007, 32'h0, "STATUS in the control reset");
    expect_at(t0 + 2, OCC_ADDR_LIMIT, 32'h21, 1'b0, "LIMIT kept through the control reset");

    align();
    k = now_cycle() + 2;
    t0 = k + 19;
    fork
      pulse_reset(1'b1, 1'b0, k, 16);
    join_none
    expect_at(t0, OCC_ADDR_STATUS, status_value(1'b1, ALL_DOMAINS, '0), 1'b0, "STATUS in t0");
    write_at(t0 + 3, OCC_ADDR_COND, 32'h5, 1'b0, "COND in t0 + 3");
    reg_expect(OCC_ADDR_COND, 32'h5, 1'b0, "COND written after the control reset");

    // BOTH RESETS
    align();
    k = now_cycle() + 2;
    t0 = k + 19;
    fork
      pulse_reset(1'b1, 1'b1, k, 16);
    join_none
    expect_at(t0, OCC_ADDR_STATUS, status_value(1'b1, ALL_DOMAINS, '0), 1'b0,
              "STATUS in the first cycle after both resets");
    expect_at(t0 + 3, OCC_ADDR_CTRL, 32'h0, 1'b0, "CTRL after both resets");
    wait_joined();
  endtask

  task automatic run_test(input string name);
    case (name)
      "case": run_case();
      "reg_reset": test_reg_reset();
      "err_w1c": test_err_w1c();
      "mission": test_mission();
      "slow_capture": test_slow_capture();
      "shift_pulses": test_shift_pulses();
      "first_access": test_first_access();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
