  // HELPERS
  // Returns in the middle of cycle target.
  task automatic at_negedge_of(input int target);
    if (clk !== 1'b0) @(negedge clk);
    if (cycle > target) fail($sformatf("cycle %0d already passed", target));
    while (cycle < target) @(negedge clk);
  endtask

  task automatic expect_irq(input int target, input logic expected, input string what);
    at_negedge_of(target);
    if (irq !== expected)
      fail($sformatf("%s: irq %b in cycle %0d, expected %b", what, irq, target, expected));
  endtask

  // Starts a run that needs no program, with the acknowledge stuck high.
  task automatic start_stuck(input logic [31:0] ctrl, output int t0);
    logic [31:0] unused;
    bit error;
    shift_total = 0;
    request_total = 0;
    @(negedge clk);
    t0 = cycle + 3;
    arm(t0, 1'b0);
    apb_at(t0, 1'b1, LB_REG_CTRL, ctrl | CTRL_START, unused, error);
    if (error) fail($sformatf("start refused in cycle %0d", t0));
  endtask

  task automatic expect_end(input int expected, input string what);
    wait_end(expected + 200);
    if (ended && end_cycle != expected)
      fail($sformatf("%s: run ended in cycle %0d, expected %0d", what, end_cycle, expected));
  endtask

  task automatic expect_results(input logic [31:0] result, input logic [31:0] err,
                                input string what);
    reg_expect(LB_REG_RESULT, result, 1'b0, {what, ", RESULT"});
    reg_expect(LB_REG_ERR, err, 1'b0, {what, ", ERR"});
    reg_expect(LB_REG_FAILS, 32'h0, 1'b0, {what, ", FAILS"});
    reg_expect(LB_REG_LAST_SIG0, 32'h0, 1'b0, {what, ", LAST_SIG0"});
    reg_expect(LB_REG_LAST_SIG1, 32'h0, 1'b0, {what, ", LAST_SIG1"});
    expect_status(16'h0, {what, ", STATUS"});
  endtask

  // REGISTER RESET VALUES AND ACCESS RULES
  task automatic test_reg_reset();
    logic [11:0] unlisted[7];
    logic [11:0] read_only[10];
    logic [31:0] pattern[8];
    power_up();

    reg_expect(LB_REG_ID, ID_VALUE, 1'b0, "ID");
    reg_expect(LB_REG_CTRL, 32'h0, 1'b0, "CTRL");
    reg_expect(LB_REG_CFG0, CFG0_RESET, 1'b0, "CFG0");
    reg_expect(LB_REG_CFG1, CFG1_RESET, 1'b0, "CFG1");
    expect_status(16'h0, "STATUS");
    reg_expect(LB_REG_PATTERN, 32'h0, 1'b0, "PATTERN");
    reg_expect(LB_REG_ERR, 32'h0, 1'b0, "ERR");
    reg_expect(LB_REG_RESULT, 32'h0, 1'b0, "RESULT");
    reg_expect(LB_REG_FAILS, 32'h0, 1'b0, "FAILS");
    reg_expect(LB_REG_FIRST_SIG0, 32'h0, 1'b0, "FIRST_SIG0");
    reg_expect(LB_REG_FIRST_SIG1, 32'h0, 1'b0, "FIRST_SIG1");
    reg_expect(LB_REG_LAST_SIG0, 32'h0, 1'b0, "LAST_SIG0");
    reg_expect(LB_REG_LAST_SIG1, 32'h0, 1'b0, "LAST_SIG1");
    reg_expect(LB_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS");
    reg_expect(LB_REG_PROG_ADDR, 32'h0, 1'b0, "PROG_ADDR");
    reg_expect(LB_REG_PROG_CMD, 32'h0, 1'b0, "PROG_CMD");
    for (int i = 0; i < LB_STAGE_WORDS; i++)
      reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), 32'h0, 1'b0, $sformatf("PROG_DATA%0d", i));
    expect_irq(cycle + 1, 1'b0, "after reset");

    // UNLISTED ADDRESSES
    unlisted = '{12'h038, 12'h03c, 12'h048, 12'h05c, 12'h080, 12'h100, 12'hffc};
    foreach (unlisted[i]) begin
      reg_expect(unlisted[i], 32'h0, 1'b1, "unlisted read");
      reg_write(unlisted[i], 32'hffff_ffff, 1'b1, "unlisted write");
    end
    reg_expect(12'h003, ID_VALUE, 1'b0, "ID with paddr[1:0] set");

    // READ-ONLY REGISTERS
    read_only = '{LB_REG_ID, LB_REG_STATUS, LB_REG_PATTERN, LB_REG_RESULT, LB_REG_FAILS,
                  LB_REG_FIRST_SIG0, LB_REG_FIRST_SIG1, LB_REG_LAST_SIG0, LB_REG_LAST_SIG1,
                  LB_REG_IRQ_STATUS};
    foreach (read_only[i]) reg_write(read_only[i], 32'hffff_ffff, 1'b0, "read-only write");
    reg_expect(LB_REG_ID, ID_VALUE, 1'b0, "ID after a write");
    reg_expect(LB_REG_STATUS, 32'h0, 1'b0, "STATUS after a write");
    reg_expect(LB_REG_RESULT, 32'h0, 1'b0, "RESULT after a write");
    reg_expect(LB_REG_FAILS, 32'h0, 1'b0, "FAILS after a write");
    reg_expect(LB_REG_LAST_SIG1, 32'h0, 1'b0, "LAST_SIG1 after a write");
    reg_expect(LB_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS after a write");

    // BYTE STROBES
    reg_write_strobe(LB_REG_CFG1, 32'hffff_ff05, 4'b0001, "CFG1 byte 0");
    reg_expect(LB_REG_CFG1, CFG1_RESET | 32'h5, 1'b0, "CFG1 after byte 0");
    reg_write_strobe(LB_REG_CFG1, 32'h0000_3700, 4'b0010, "CFG1 byte 1");
    reg_expect(LB_REG_CFG1, CFG1_RESET | 32'h3705, 1'b0, "CFG1 after byte 1");
    reg_write_strobe(LB_REG_CFG0, 32'h0003_0000, 4'b0100, "CFG0 byte 2");
    reg_expect(LB_REG_CFG0, CFG0_RESET | 32'h0003_0000, 1'b0, "CFG0 after byte 2");

    // CTRL FIELDS
    reg_write(LB_REG_CTRL, 32'h0000_1f04, 1'b0, "CTRL fields");
    reg_expect(LB_REG_CTRL, 32'h0000_1f04, 1'b0, "CTRL fields");
    reg_write(LB_REG_CTRL, 32'hffff_e0f8, 1'b0, "CTRL unlisted bits");
    reg_expect(LB_REG_CTRL, 32'h0, 1'b0, "CTRL unlisted bits");
    reg_write(LB_REG_CTRL, CTRL_ABORT | CTRL_STOP | CTRL_DONE_IRQ, 1'b0, "abort while idle");
    reg_expect(LB_REG_CTRL, CTRL_STOP | CTRL_DONE_IRQ, 1'b0, "abort while idle");
    reg_expect(LB_REG_RESULT, 32'h0, 1'b0, "abort while idle");
    reg_write_strobe(LB_REG_CTRL, CTRL_DONE_IRQ | CTRL_START, 4'b1110, "start without lane 0");
    reg_expect(LB_REG_CTRL, CTRL_STOP | CTRL_DONE_IRQ, 1'b0, "start without lane 0");
    expect_status(16'h0, "start without lane 0");
    reg_expect(LB_REG_RESULT, 32'h0, 1'b0, "start without lane 0");
    reg_write(LB_REG_CTRL, 32'h0, 1'b0, "CTRL clear");

    // PROGRAM ACCESS
    reg_write(LB_REG_PROG_ADDR, 32'h1ff, 1'b0, "PROG_ADDR");
    reg_expect(LB_REG_PROG_ADDR, 32'hff, 1'b0, "PROG_ADDR width");
    for (int i = 0; i < LB_STAGE_WORDS; i++) begin
      pattern[i] = 32'h1357_9bdf ^ (32'h0101_0101 * (i + 1)) ^ (i << 28);
      reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), pattern[i], 1'b0, "PROG_DATA");
    end
    for (int i = 0; i < LB_STAGE_WORDS; i++)
      reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), pattern[i], 1'b0, "PROG_DATA staged");
    reg_write(LB_REG_PROG_CMD, 32'h1, 1'b0, "write without increment");
    reg_expect(LB_REG_PROG_ADDR, 32'hff, 1'b0, "write without increment");
    reg_write(LB_REG_PROG_CMD, 32'h5, 1'b0, "write with increment at 255");
    reg_expect(LB_REG_PROG_ADDR, 32'h0, 1'b0, "increment wraps");
    reg_write(LB_REG_PROG_ADDR, 32'hff, 1'b0, "PROG_ADDR");
    for (int i = 0; i < LB_STAGE_WORDS; i++)
      reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), 32'h0, 1'b0, "PROG_DATA clear");
    reg_write(LB_REG_PROG_CMD, 32'h3, 1'b1, "PROG_CMD with write and read");
    reg_expect(LB_REG_PROG_ADDR, 32'hff, 1'b0, "refused PROG_CMD");
    reg_expect(LB_REG_PROG_DATA0, 32'h0, 1'b0, "refused PROG_CMD");
    reg_write(LB_REG_PROG_CMD, 32'h4, 1'b0, "PROG_CMD increment only");
    reg_write(LB_REG_PROG_CMD, 32'h0, 1'b0, "PROG_CMD empty");
    reg_expect(LB_REG_PROG_ADDR, 32'hff, 1'b0, "PROG_CMD without access");
    reg_write(LB_REG_PROG_CMD, 32'h2, 1'b0, "read back");
    for (int i = 0; i < LB_STAGE_WORDS; i++)
      reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), pattern[i], 1'b0, "word 255 read back");
    reg_expect(LB_REG_PROG_ADDR, 32'hff, 1'b0, "read without increment");

    for (int w = 0; w < 3; w++) begin
      reg_write(LB_REG_PROG_ADDR, 32'h10 + w, 1'b0, "PROG_ADDR");
      for (int i = 0; i < LB_STAGE_WORDS; i++)
        reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), pattern[i] + w, 1'b0, "PROG_DATA");
      reg_write(LB_REG_PROG_CMD, 32'h1, 1'b0, "word write");
    end
    reg_write(LB_REG_PROG_ADDR, 32'h10, 1'b0, "PROG_ADDR");
    for (int w = 0; w < 3; w++) begin
      reg_write(LB_REG_PROG_CMD, 32'h6, 1'b0, "read with increment");
      for (int i = 0; i < LB_STAGE_WORDS; i++)
        reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), pattern[i] + w, 1'b0,
                   $sformatf("word %0d read back", 16 + w));
    end
    reg_expect(LB_REG_PROG_ADDR, 32'h13, 1'b0, "read with increment");
  endtask

  // REFUSED TRANSFERS
  task automatic test_reg_refused();
    logic [31:0] cfg0_legal;
    logic [31:0] cfg1_legal;
    int t0;
    int access;
    logic [31:0] unused;
    bit error;
    power_up();

    // IDLE
    reg_write(LB_REG_CFG0, 32'h0, 1'b1, "N = 0");
    if (LB_N_MIN > 1) reg_write(LB_REG_CFG0, 32'(LB_N_MIN - 1), 1'b1, "N below the minimum");
    if (NCH < 511) reg_write(LB_REG_CFG0, 32'(NCH + 1), 1'b1, "N above NCH");
    reg_write(LB_REG_CFG0, 32'd8192 << 16 | 32'(NCH), 1'b1, "L = 8,193");
    reg_expect(LB_REG_CFG0, CFG0_RESET, 1'b0, "CFG0 after refused writes");
    reg_write(LB_REG_CFG0, 32'd8191 << 16 | 32'(LB_N_MIN), 1'b0, "L = 8,192 and the smallest N");
    reg_expect(LB_REG_CFG0, 32'd8191 << 16 | 32'(LB_N_MIN), 1'b0, "CFG0 limits");
    reg_write(LB_REG_CFG1, 32'd15 << 16, 1'b1, "W = 15");
    reg_write(LB_REG_CFG1, 32'h0, 1'b1, "W = 0");
    reg_expect(LB_REG_CFG1, CFG1_RESET, 1'b0, "CFG1 after refused writes");
    reg_write(LB_REG_CFG1, 32'd16 << 16 | 32'h7, 1'b0, "W = 16, cadence 8");
    reg_expect(LB_REG_CFG1, 32'd16 << 16 | 32'h7, 1'b0, "CFG1 limits");
    reg_write(LB_REG_CFG1, 32'd1023 << 16, 1'b0, "W = 1,023");
    reg_expect(LB_REG_CFG1, 32'd1023 << 16, 1'b0, "CFG1 largest window");

    reg_write(LB_REG_CTRL, CTRL_STOP | CTRL_DONE_IRQ, 1'b0, "CTRL");
    reg_write(LB_REG_CTRL, CTRL_START | CTRL_ABORT, 1'b1, "start and abort");
    reg_write(LB_REG_CTRL, CTRL_START | CTRL_ABORT | 32'h1e00, 1'b1, "start and abort");
    reg_expect(LB_REG_CTRL, CTRL_STOP | CTRL_DONE_IRQ, 1'b0, "CTRL after refused writes");
    reg_expect(LB_REG_RESULT, 32'h0, 1'b0, "no run after refused starts");
    expect_status(16'h0, "no run after refused starts");
    reg_write(LB_REG_PROG_CMD, 32'h3, 1'b1, "PROG_CMD with both bits");
    reg_write(LB_REG_PROG_CMD, 32'h7, 1'b1, "PROG_CMD with both bits and increment");
    reg_expect(LB_REG_PROG_ADDR, 32'h0, 1'b0, "PROG_ADDR after refused commands");

    // WHILE ACTIVE
    // An acknowledge stuck high holds the run in the start wait.
    reg_write(LB_REG_PROG_ADDR, 32'h21, 1'b0, "PROG_ADDR");
    reg_write(LB_REG_PROG_DATA0, 32'h1234_5678, 1'b0, "PROG_DATA0");
    cfg0_legal = 32'd15 << 16 | 32'(LB_N_MIN);
    cfg1_legal = 32'd100 << 16 | 32'h0201;
    reg_write(LB_REG_CFG0, cfg0_legal, 1'b0, "CFG0");
    reg_write(LB_REG_CFG1, cfg1_legal, 1'b0, "CFG1");
    reg_write(LB_REG_CTRL, 32'h0, 1'b0, "CTRL");
    occ.mode = OCC_STUCK;
    idle_cycles(4);
    start_stuck(32'h0, t0);

    expect_status(16'h3, "STATUS in the start wait");
    reg_expect(LB_REG_PATTERN, 32'h0, 1'b0, "PATTERN in the start wait");
    reg_expect(LB_REG_RESULT, RESULT_STARTED, 1'b0, "RESULT in the start wait");
    reg_write(LB_REG_CFG0, 32'd31 << 16 | 32'(NCH), 1'b1, "CFG0 while active");
    reg_write(LB_REG_CFG1, 32'd200 << 16, 1'b1, "CFG1 while active");
    reg_expect(LB_REG_CFG0, cfg0_legal, 1'b0, "CFG0 kept");
    reg_expect(LB_REG_CFG1, cfg1_legal, 1'b0, "CFG1 kept");
    reg_write(LB_REG_CTRL, CTRL_START, 1'b1, "start while active");
    reg_write(LB_REG_CTRL, CTRL_START | CTRL_STOP, 1'b1, "start while active");
    reg_write(LB_REG_CTRL, CTRL_START | CTRL_ABORT, 1'b1, "start and abort while active");
    reg_expect(LB_REG_CTRL, 32'h0, 1'b0, "CTRL kept");
    reg_expect(LB_REG_PROG_ADDR, 32'h0, 1'b1, "PROG_ADDR read while active");
    reg_write(LB_REG_PROG_ADDR, 32'h5, 1'b1, "PROG_ADDR write while active");
    reg_expect(LB_REG_PROG_DATA0, 32'h0, 1'b1, "PROG_DATA0 read while active");
    reg_write(LB_REG_PROG_DATA0 + 12'd12, 32'hffff_ffff, 1'b1, "PROG_DATA3 write while active");
    reg_write(LB_REG_PROG_CMD, 32'h1, 1'b1, "PROG_CMD write while active");
    reg_write(LB_REG_PROG_CMD, 32'h6, 1'b1, "PROG_CMD read while active");
    reg_expect(LB_REG_PROG_CMD, 32'h0, 1'b1, "PROG_CMD read while active");
    expect_status(16'h3, "STATUS still in the start wait");

    // ABORT IN THE START WAIT
    apb_next(1'b1, LB_REG_CTRL, CTRL_ABORT, 4'hF, unused, error, access);
    if (error) fail("abort refused");
    expect_end(access + 1, "abort in the start wait");
    idle_cycles(2);
    expect_results(RESULT_STARTED | RESULT_DONE | ERR_ABORTED << 4, ERR_ABORTED,
                   "aborted start wait");
    checking = 1'b0;
    reg_expect(LB_REG_PROG_ADDR, 32'h21, 1'b0, "PROG_ADDR after the run");
    reg_expect(LB_REG_PROG_DATA0, 32'h1234_5678, 1'b0, "PROG_DATA0 after the run");
    reg_expect(LB_REG_PROG_DATA0 + 12'd12, 32'h0, 1'b0, "PROG_DATA3 after the run");
    reg_expect(LB_REG_CFG0, cfg0_legal, 1'b0, "CFG0 after the run");
  endtask

  // W1C MEETS AN ERROR EVENT
  task automatic test_reg_w1c();
    int t0;
    int limit_end;
    logic [31:0] unused;
    bit error;
    power_up();
    occ.mode = OCC_STUCK;
    idle_cycles(4);
    start_stuck(32'h0, t0);
    limit_end = t0 + 1 + LB_LIMIT;

    // The clear of the clock-controller bit meets the limit in cycle e.
    apb_at(limit_end, 1'b1, LB_REG_ERR, ERR_CLOCK, unused, error);
    if (error) fail("ERR write refused");
    expect_end(limit_end, "limit in the start wait");
    reg_expect(LB_REG_ERR, ERR_CLOCK, 1'b0, "ERR after a clear in the event cycle");
    reg_expect(LB_REG_RESULT, RESULT_STARTED | RESULT_DONE | ERR_CLOCK << 4, 1'b0,
               "RESULT after the limit");
    checking = 1'b0;

    reg_write(LB_REG_ERR, 32'h0, 1'b0, "W1C of nothing");
    reg_write(LB_REG_ERR, ERR_PROGRAM | ERR_TIMEOUT | ERR_ABORTED, 1'b0, "W1C of other bits");
    reg_expect(LB_REG_ERR, ERR_CLOCK, 1'b0, "ERR after clearing other bits");
    reg_write(LB_REG_ERR, 32'hffff_fff0 | ERR_CLOCK, 1'b0, "W1C of the bit");
    reg_expect(LB_REG_ERR, 32'h0, 1'b0, "ERR after the clear");
    reg_expect(LB_REG_RESULT, RESULT_STARTED | RESULT_DONE | ERR_CLOCK << 4, 1'b0,
               "RESULT keeps its flags");

    // A clear one cycle after the event removes the bit.
    start_stuck(32'h0, t0);
    limit_end = t0 + 1 + LB_LIMIT;
    apb_at(limit_end + 1, 1'b1, LB_REG_ERR, ERR_CLOCK, unused, error);
    expect_end(limit_end, "second limit");
    reg_expect(LB_REG_ERR, 32'h0, 1'b0, "ERR after a clear one cycle later");
    checking = 1'b0;
    occ.mode = OCC_ANSWER;
    reset_occ();
  endtask

  // INTERRUPT
  task automatic test_reg_irq();
    int t0;
    int limit_end;
    int access;
    int preset_first;
    logic [31:0] unused;
    bit error;
    power_up();
    occ.mode = OCC_STUCK;
    idle_cycles(4);

    // DONE AND ERROR ENABLES
    start_stuck(CTRL_DONE_IRQ | ERR_CLOCK << 9, t0);
    limit_end = t0 + 1 + LB_LIMIT;
    expect_irq(limit_end + 1, 1'b0, "before IRQ_STATUS");
    expect_irq(limit_end + 2, 1'b1, "one clock after IRQ_STATUS");
    for (int i = 3; i < 20; i++) expect_irq(limit_end + i, 1'b1, "level");
    checking = 1'b0;
    reg_expect(LB_REG_IRQ_STATUS, 32'h9, 1'b0, "IRQ_STATUS with done and clock enables");

    // CLEAR BY ENABLE, THEN BY ERR
    apb_next(1'b1, LB_REG_CTRL, ERR_CLOCK << 9, 4'hF, unused, error, access);
    reg_expect(LB_REG_IRQ_STATUS, 32'h8, 1'b0, "IRQ_STATUS with the clock enable");
    expect_irq(cycle + 2, 1'b1, "clock bit still enabled");
    apb_next(1'b1, LB_REG_ERR, ERR_CLOCK, 4'hF, unused, error, access);
    expect_irq(access + 1, 1'b1, "in the cycle after the clear");
    expect_irq(access + 2, 1'b0, "two cycles after the clear");
    reg_expect(LB_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS after the clear");

    // DONE CLEARED BY THE NEXT START
    apb_next(1'b1, LB_REG_CTRL, CTRL_DONE_IRQ, 4'hF, unused, error, access);
    expect_irq(access + 1, 1'b0, "done enable written");
    expect_irq(access + 2, 1'b1, "done enable set");
    start_stuck(CTRL_DONE_IRQ, t0);
    expect_irq(t0 + 1, 1'b1, "in the cycle after the start");
    expect_irq(t0 + 2, 1'b0, "after the start cleared done");

    // ABORTED ENABLE
    apb_next(1'b1, LB_REG_CTRL, CTRL_ABORT | ERR_ABORTED << 9, 4'hF, unused, error, access);
    expect_end(access + 1, "abort");
    expect_irq(access + 3, 1'b1, "aborted bit enabled");
    checking = 1'b0;
    reg_expect(LB_REG_IRQ_STATUS, ERR_ABORTED << 1, 1'b0, "IRQ_STATUS with the aborted enable");
    apb_next(1'b1, LB_REG_CTRL, 32'h0, 4'hF, unused, error, access);
    expect_irq(access + 2, 1'b0, "enables cleared");

    // REGISTER RESET
    // With the aborted bit enabled again, irq stays high until the register
    // domain enters reset, three clocks after presetn falls in cycle p. The
    // flop is reset with the registers, so irq is low from cycle p + 3 on.
    apb_next(1'b1, LB_REG_CTRL, ERR_ABORTED << 9, 4'hF, unused, error, access);
    expect_irq(access + 2, 1'b1, "aborted bit enabled again");
    preset_first = access + 4;
    fork
      pulse_presetn(preset_first, 4);
      for (int c = preset_first; c < preset_first + LB_RST_STAGES + 8; c++)
        expect_irq(c, c < preset_first + LB_RST_STAGES,
                   $sformatf("presetn low in cycles p to p + 3, p + %0d", c - preset_first));
    join
    reg_expect(LB_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS after the register reset");
    reg_expect(LB_REG_CTRL, 32'h0, 1'b0, "CTRL after the register reset");
    reg_expect(LB_REG_ERR, 32'h0, 1'b0, "ERR after the register reset");
    expect_irq(cycle + 1, 1'b0, "after the register reset");
    occ.mode = OCC_ANSWER;
    reset_occ();
  endtask

  // STUCK ACKNOWLEDGE AT A START
  task automatic test_lb2_start_stuck();
    int t0;
    int access;
    logic [31:0] data;
    bit error;
    power_up();
    occ.mode = OCC_STUCK;
    idle_cycles(4);

    start_stuck(32'h0, t0);
    expect_end(t0 + 1 + LB_LIMIT, "limit at the start");
    idle_cycles(2);
    expect_results(RESULT_STARTED | RESULT_DONE | ERR_CLOCK << 4, ERR_CLOCK, "limit at the start");
    checking = 1'b0;
    reg_write(LB_REG_ERR, 32'hf, 1'b0, "clear ERR");

    // ABORT IN THE WAIT
    start_stuck(32'h0, t0);
    apb_at(t0 + 300, 1'b1, LB_REG_CTRL, CTRL_ABORT, data, error);
    expect_end(t0 + 301, "abort in the start wait");
    idle_cycles(2);
    expect_results(RESULT_STARTED | RESULT_DONE | ERR_ABORTED << 4, ERR_ABORTED,
                   "abort in the start wait");
    checking = 1'b0;
    reg_write(LB_REG_ERR, 32'hf, 1'b0, "clear ERR");

    // REGISTER RESET IN THE WAIT
    // The pin is low in cycles t0 + 50 to t0 + 53, the register domain in reset
    // from t0 + 53 to t0 + 56.
    start_stuck(32'h0, t0);
    fork
      pulse_presetn(t0 + 50, 4);
    join_none
    apb_at(t0 + 55, 1'b0, LB_REG_RESULT, 32'h0, data, error);
    if (!error || data !== 32'h0)
      fail($sformatf("read in the register reset: 0x%08x pslverr %0d", data, error));
    apb_now(1'b0, LB_REG_CFG1, 32'h0, data, error);
    if (error || data !== CFG1_RESET)
      fail($sformatf("first read after the register reset: CFG1 0x%08x pslverr %0d", data, error));
    expect_end(t0 + 53, "register reset in the start wait");
    idle_cycles(2);
    expect_results(32'h0, 32'h0, "register reset in the start wait");
    checking = 1'b0;
    occ.mode = OCC_ANSWER;
    reset_occ();
  endtask

  // CASE RUNS
  task automatic test_case();
    if (!load_case(case_folder)) return;
    run_case(1'b1, "case");
  endtask

  // POLLING A FAILING RUN
  task automatic test_lb1_poll();
    int t0;
    int expected_end;
    int access;
    int reads;
    logic [31:0] data;
    bit error;
    if (!load_case(case_folder)) return;
    run_case(1'b1, "passing run");
    if (!open_case("dir_lb1_fault")) return;
    case_start(1'b0, 1'b0, t0);

    // Reads follow each other from t0 + 2, the first access after the start.
    expected_end = t0 + int'(result_mem[0]);
    access = t0 + 2;
    reads = 0;
    forever begin
      apb_now(1'b0, LB_REG_RESULT, 32'h0, data, error);
      reads++;
      if (error) fail($sformatf("RESULT read refused in cycle %0d", access));
      if (access <= expected_end) begin
        if (data[2:0] !== 3'b001)
          fail($sformatf("RESULT 0x%08x in cycle %0d during the run", data, access));
      end else begin
        if (data !== result_mem[1])
          fail($sformatf("RESULT 0x%08x in cycle %0d after the end, expected 0x%08x", data,
                         access, result_mem[1]));
        break;
      end
      if (failures > REPORT_LIMIT || access > expected_end + 10) break;
      access += 2;
    end
    if (reads < 2) fail("the faulty run is too short to poll");
    case_finish("faulty run");
  endtask

  // A RUN CUT BY THE CONTROLLER RESET
  task automatic test_lb1_reset_cut();
    int t0;
    int target;
    logic [31:0] data;
    bit error;
    if (!load_case(case_folder)) return;
    run_case(1'b1, "passing run");
    case_start(1'b0, 1'b0, t0);
    if (case_l() < 2) begin
      fail("the case needs L of at least 2");
      return;
    end
    target = t0 + shift_cycle(case_l() / 2);
    cut = target;
    request_cut = target + 1;
    pulse_rst(target - LB_RST_STAGES, 4);
    apb_at(target + 4, 1'b0, LB_REG_RESULT, 32'h0, data, error);
    if (error || data !== RESULT_STARTED)
      fail($sformatf("RESULT 0x%08x pslverr %0d in the first cycle after the reset", data, error));
    if (!ended || end_cycle != target - 1)
      fail($sformatf("lb_chain_sel last high in cycle %0d, expected %0d", end_cycle, target - 1));
    check_prefix("run cut by the controller reset");
    checking = 1'b0;
    expect_cut_results(target - t0, "after the controller reset");
    expect_status(16'h0, "STATUS after the controller reset");
    reg_expect(LB_REG_CFG0, cfg0_value(), 1'b0, "CFG0 kept through the controller reset");
    reg_expect(LB_REG_CFG1, cfg1_value(), 1'b0, "CFG1 kept through the controller reset");
  endtask

  // ACKNOWLEDGE STUCK HIGH AT A CAPTURE
  // Variant 0 waits for the limit, 1 aborts in the wait, 2 pulses presetn in
  // the wait. A clean run follows.
  task automatic test_lb2_capture_stuck();
    int t0;
    int first_request;
    int limit_end;
    logic [31:0] data;
    bit error;
    string labels[3];
    labels = '{"stuck acknowledge", "abort in the stuck wait", "register reset in the stuck wait"};
    if (!load_case(case_folder)) return;
    if (request_total < 1 || setup_mem[6] != 0) begin
      fail("the case needs a capture and an answering clock controller");
      return;
    end
    for (int variant = 0; variant < 3; variant++) begin
      case_start(variant == 0, 1'b0, t0);
      first_request = t0 + int'(request_mem[0]);
      limit_end = first_request - 1 + LB_LIMIT;
      cut = first_request + 1;
      request_cut = first_request + 1;
      while (lb_capture_ack !== 1'b1 && cycle < first_request + case_latency() + 10)
        @(negedge clk);
      occ.mode = OCC_STUCK;
      if (variant == 1) begin
        apb_at(first_request + 100, 1'b1, LB_REG_CTRL, CTRL_ABORT, data, error);
        if (error) fail("abort refused");
      end else if (variant == 2) begin
        pulse_presetn(first_request + 100, 4);
      end
      expect_end(limit_end, labels[variant]);
      check_prefix(labels[variant]);
      idle_cycles(2);
      case (variant)
        0:
        expect_results(RESULT_STARTED | RESULT_DONE | (ERR_TIMEOUT | ERR_CLOCK) << 4,
                       ERR_TIMEOUT | ERR_CLOCK, labels[variant]);
        1:
        expect_results(RESULT_STARTED | RESULT_DONE | (ERR_TIMEOUT | ERR_CLOCK | ERR_ABORTED) << 4,
                       ERR_TIMEOUT | ERR_CLOCK | ERR_ABORTED, labels[variant]);
        default: expect_results(32'h0, 32'h0, labels[variant]);
      endcase
      checking = 1'b0;
      occ.mode = int'(setup_mem[6]);
      reset_occ();
      wait_handshake_idle(cycle + 100);
    end
    run_case(1'b0, "run after the stuck acknowledge");
  endtask

  // CONTROLLER RESET IN EACH PHASE OF THE HANDSHAKE
  task automatic test_lb4_reset_hs();
    int t0;
    int first_request;
    int target;
    int latency;
    logic [31:0] unused;
    bit error;
    string labels[3];
    labels = '{"request before the acknowledge", "acknowledge high", "release"};
    if (!load_case(case_folder)) return;
    latency = case_latency();
    if (request_total < 1 || setup_mem[6] != 0) begin
      fail("the case needs a capture and an answering clock controller");
      return;
    end
    for (int phase = 0; phase < 3; phase++) begin
      case_start(phase == 0, 1'b0, t0);
      first_request = t0 + int'(request_mem[0]);
      case (phase)
        0: target = first_request;
        1: target = first_request + 1 + latency;
        default: target = first_request + 5 + latency;
      endcase
      cut = target;
      request_cut = target + 1;
      pulse_rst(target - LB_RST_STAGES, 4);
      @(negedge clk);
      check_prefix({"reset in ", labels[phase]});

      // START IN THE FIRST CYCLE AFTER THE RESET
      arm(target + 4, 1'b1);
      apb_at(target + 4, 1'b1, LB_REG_CTRL, setup_mem[13] | CTRL_START, unused, error);
      if (error) fail($sformatf("start after the reset in %s refused", labels[phase]));
      case_finish({"run after the reset in ", labels[phase]});
      wait_handshake_idle(cycle + 200);
    end
  endtask

  // LIMIT, LATE ACKNOWLEDGE, NEW RUN
  task automatic test_lb4_limit_late();
    if (!load_case(case_folder)) return;
    if (setup_mem[6] != 1) begin
      fail("the case needs a silent clock controller");
      return;
    end
    run_case(1'b1, "run to the limit");
    if (lb_capture_req !== 1'b1 || lb_req_sel !== 1'b1)
      fail("the open request was not kept after the limit");
    occ.mode = OCC_ANSWER;
    occ.latency = 3;
    wait_handshake_idle(cycle + 100);
    if (!open_case("dir_lb1_pass")) return;
    run_case(1'b0, "new run after the late acknowledge");
  endtask

  // RESETS IN MID-RUN
  // Phase 0 of the case has two patterns, so its flush ends with shift 3L - 1.
  task automatic test_lb4_midrun();
    int t0;
    int target;
    int run_end;
    int length;
    int flush_last;
    bit first;
    logic [31:0] data;
    bit error;
    string points[3];
    points = '{"shift", "capture", "drain"};
    if (!load_case(case_folder)) return;
    length = case_l();
    flush_last = 3 * length - 1;
    if (request_total < 3 || shift_total < flush_last + 2 || setup_mem[6] != 0 ||
        shift_cycle(flush_last + 1) < shift_cycle(flush_last) + 5) begin
      fail("the case does not have the expected first phase");
      return;
    end
    first = 1'b1;
    for (int kind = 0; kind < 2; kind++)
      for (int point = 0; point < 3; point++) begin
        string what;
        what = {kind == 0 ? "controller" : "register", " reset in ", points[point]};
        case_start(first, 1'b0, t0);
        first = 1'b0;
        case (point)
          0: target = t0 + shift_cycle(length + length / 2);
          1: target = t0 + int'(request_mem[1]) + 2;
          default: target = t0 + shift_cycle(flush_last) + 1;
        endcase

        if (kind == 0) begin
          cut = target;
          request_cut = target + 1;
          fork
            pulse_rst(target - LB_RST_STAGES, 4);
          join_none
          apb_at(target, 1'b1, LB_REG_CTRL, CTRL_START, data, error);
          if (!error) fail($sformatf("%s: start accepted in the controller reset", what));
          apb_now(1'b0, LB_REG_STATUS, 32'h0, data, error);
          if (!error || data !== 32'h0)
            fail($sformatf("%s: STATUS 0x%08x pslverr %0d in the reset", what, data, error));
          apb_now(1'b0, LB_REG_STATUS, 32'h0, data, error);
          if (error || data[15:0] !== 16'h0)
            fail($sformatf("%s: STATUS 0x%08x pslverr %0d after the reset", what, data, error));
          if (!ended || end_cycle != target - 1)
            fail($sformatf("%s: lb_chain_sel last high in %0d, expected %0d", what, end_cycle,
                           target - 1));
          check_prefix(what);
          expect_cut_results(target - t0, what);
          expect_status(16'h0, {what, ", STATUS"});
          reg_expect(LB_REG_CFG0, cfg0_value(), 1'b0, {what, ", CFG0 kept"});
        end else begin
          run_end = point == 1 ? t0 + int'(request_mem[1]) + 7 + case_latency() : target;
          cut = run_end + 1;
          request_cut = run_end + 1;
          fork
            pulse_presetn(target - LB_RST_STAGES, 4);
          join_none
          apb_at(target + 2, 1'b0, LB_REG_CFG0, 32'h0, data, error);
          if (!error || data !== 32'h0)
            fail($sformatf("%s: CFG0 0x%08x pslverr %0d in the reset", what, data, error));
          if (point == 1) begin
            apb_now(1'b1, LB_REG_CTRL, CTRL_START, data, error);
            if (error !== (target + 4 <= run_end))
              fail($sformatf("%s: start in cycle %0d with the run ending in %0d, pslverr %0d",
                             what, target + 4, run_end, error));
          end else begin
            apb_now(1'b0, LB_REG_CFG0, 32'h0, data, error);
            if (error || data !== CFG0_RESET)
              fail($sformatf("%s: CFG0 0x%08x pslverr %0d after the reset", what, data, error));
          end
          expect_end(run_end, what);
          check_prefix(what);
          idle_cycles(2);
          expect_results(32'h0, 32'h0, what);
        end
        checking = 1'b0;
        wait_handshake_idle(cycle + 200);
      end
    run_case(1'b0, "clean run after the resets");
  endtask

  // PROGRAM ACCESS DURING A RUN
  task automatic test_lb4_prog_access();
    int t0;
    int access;
    int words;
    logic [31:0] data;
    bit error;
    if (!load_case(case_folder)) return;
    words = int'(setup_mem[12]);
    if (int'(result_mem[0]) < 60 || words < 1) begin
      fail("the case is too short for accesses during the run");
      return;
    end
    case_start(1'b1, 1'b0, t0);
    reg_expect(LB_REG_PROG_ADDR, 32'h0, 1'b1, "PROG_ADDR read during the run");
    reg_write(LB_REG_PROG_ADDR, 32'h0, 1'b1, "PROG_ADDR write during the run");
    for (int i = 0; i < LB_STAGE_WORDS; i++)
      reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), 32'hffff_ffff, 1'b1, "PROG_DATA write during the run");
    reg_write(LB_REG_PROG_CMD, 32'h1, 1'b1, "PROG_CMD write during the run");
    reg_write(LB_REG_PROG_CMD, 32'h5, 1'b1, "PROG_CMD write during the run");
    reg_expect(LB_REG_PROG_DATA0, 32'h0, 1'b1, "PROG_DATA0 read during the run");
    reg_write(LB_REG_PROG_CMD, 32'h2, 1'b1, "PROG_CMD read during the run");
    apb_next(1'b0, LB_REG_PROG_DATA0 + 12'd28, 32'h0, 4'h0, data, error, access);
    if (!error || data !== 32'h0) fail("PROG_DATA7 read during the run not refused");
    if (access > t0 + int'(result_mem[0])) fail("accesses did not fall inside the run");
    case_finish("run with program accesses");

    reg_expect(LB_REG_PROG_ADDR, 32'(words % 256), 1'b0, "PROG_ADDR after the run");
    reg_expect(LB_REG_PROG_DATA0, program_mem[words-1][31:0], 1'b0, "staged word after the run");
    reg_write(LB_REG_PROG_ADDR, 32'h0, 1'b0, "PROG_ADDR");
    for (int w = 0; w < words; w++) begin
      reg_write(LB_REG_PROG_CMD, 32'h6, 1'b0, "read back");
      for (int i = 0; i < LB_STAGE_WORDS; i++)
        reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), program_mem[w][32*i+:32], 1'b0,
                   $sformatf("program word %0d", w));
    end
  endtask

  // RESULTS KEPT THROUGH A CONTROLLER RESET
  // The reset is placed at every compare and in the cycle after it, so each
  // compare is seen both lost and recorded, and once more at a cycle drawn
  // from the case seed.
  task automatic test_reset_counts();
    int t0;
    int firsts[$];
    int run_end;
    if (!load_case(case_folder)) return;
    run_end = int'(result_mem[0]);
    if (event_total < 2 || run_end < 40) begin
      fail("the case needs at least two compares");
      return;
    end
    for (int e = 0; e < event_total; e++) begin
      firsts.push_back(int'(event_mem[e][255:224]));
      firsts.push_back(int'(event_mem[e][255:224]) + 1);
    end
    void'($urandom(setup_mem[11]));
    firsts.push_back(int'($urandom_range(run_end, 8)));

    foreach (firsts[i]) begin
      string what;
      int first;
      first = firsts[i];
      what = $sformatf("controller reset from t0 + %0d", first);
      case_start(i == 0, 1'b0, t0);
      cut = t0 + first;
      request_cut = t0 + first + 1;
      pulse_rst(t0 + first - LB_RST_STAGES, 4);
      at_negedge_of(t0 + first + 4);
      if (!ended) fail($sformatf("%s: lb_chain_sel still high", what));
      else if (end_cycle != t0 + (first - 1 < run_end ? first - 1 : run_end))
        fail($sformatf("%s: lb_chain_sel last high in t0 + %0d", what, end_cycle - t0));
      check_prefix(what);
      checking = 1'b0;
      expect_cut_results(first, what);
      expect_status(16'h0, {what, ", STATUS"});
      wait_handshake_idle(cycle + 200);
    end
  endtask

  // PROG_CMD IN THE LAST CYCLE BEFORE A CONTROLLER RESET
  // Variant 0 writes with increment, variant 1 reads with increment. A second
  // PROG_CMD inside the reset must be refused and leave the next word alone.
  task automatic write_word(input logic [7:0] address, input logic [31:0] word[8]);
    reg_write(LB_REG_PROG_ADDR, 32'(address), 1'b0, "PROG_ADDR");
    for (int i = 0; i < LB_STAGE_WORDS; i++)
      reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), word[i], 1'b0, "PROG_DATA");
    reg_write(LB_REG_PROG_CMD, 32'h1, 1'b0, "PROG_CMD write");
  endtask

  task automatic expect_word(input logic [7:0] address, input logic [31:0] word[8],
                             input string what);
    reg_write(LB_REG_PROG_ADDR, 32'(address), 1'b0, "PROG_ADDR");
    reg_write(LB_REG_PROG_CMD, 32'h2, 1'b0, "PROG_CMD read");
    for (int i = 0; i < LB_STAGE_WORDS; i++)
      reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), word[i], 1'b0,
                 $sformatf("%s, word %0d PROG_DATA%0d", what, address, i));
  endtask

  task automatic test_prog_cmd_reset();
    logic [31:0] target_word[8];
    logic [31:0] next_word[8];
    logic [31:0] staged[8];
    logic [31:0] expected[8];
    logic [31:0] data;
    logic [7:0] address;
    bit error;
    int first;
    string what;
    if (!load_case(case_folder)) return;
    void'($urandom(setup_mem[11]));
    power_up();
    for (int variant = 0; variant < 2; variant++) begin
      what = variant == 0 ? "PROG_CMD write before the reset" : "PROG_CMD read before the reset";
      address = 8'($urandom_range(254, 0));
      for (int i = 0; i < LB_STAGE_WORDS; i++) begin
        target_word[i] = $urandom;
        next_word[i] = $urandom;
        staged[i] = $urandom;
      end
      write_word(address, target_word);
      write_word(address + 8'd1, next_word);
      reg_write(LB_REG_PROG_ADDR, 32'(address), 1'b0, "PROG_ADDR");
      for (int i = 0; i < LB_STAGE_WORDS; i++)
        reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), staged[i], 1'b0, "PROG_DATA");
      for (int i = 0; i < LB_STAGE_WORDS; i++) expected[i] = variant == 0 ? staged[i] : target_word[i];

      @(negedge clk);
      first = cycle + 12;
      fork
        pulse_rst(first - LB_RST_STAGES, 4);
      join_none
      apb_at(first - 1, 1'b1, LB_REG_PROG_CMD, variant == 0 ? 32'h5 : 32'h6, data, error);
      if (error) fail($sformatf("%s: refused in cycle %0d", what, first - 1));
      apb_now(1'b0, LB_REG_PROG_DATA0, 32'h0, data, error);
      if (error || data !== expected[0])
        fail($sformatf("%s: PROG_DATA0 0x%08x pslverr %0d in the reset, expected 0x%08x", what,
                       data, error, expected[0]));
      apb_now(1'b1, LB_REG_PROG_CMD, 32'h1, data, error);
      if (!error) fail($sformatf("%s: PROG_CMD accepted in the controller reset", what));
      at_negedge_of(first + 5);

      reg_expect(LB_REG_PROG_ADDR, 32'(address + 8'd1), 1'b0, {what, ", PROG_ADDR"});
      for (int i = 0; i < LB_STAGE_WORDS; i++)
        reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), expected[i], 1'b0,
                   $sformatf("%s, staged PROG_DATA%0d", what, i));
      expect_word(address, expected, what);
      expect_word(address + 8'd1, next_word, {what, ", refused command"});
    end
  endtask

  // CTRL ABORT AFTER A REGISTER RESET HAS ABORTED THE RUN
  // The case's abort cycle places the register reset, whose domain is in reset
  // from t0 + abort_cycle + 1 for four clocks inside the first capture. The
  // model's end is that of the same abort made by CTRL.
  task automatic test_abort_after_preset();
    int t0;
    int first;
    int run_end;
    int write_at[3];
    logic [31:0] data;
    bit error;
    if (!load_case(case_folder)) return;
    first = int'(setup_mem[10]) + 1;
    run_end = int'(result_mem[0]);
    setup_mem[10] = 0;
    if (first < 8 || request_total < 1 || run_end < first + 12) begin
      fail("the case does not place the register reset inside a long capture");
      return;
    end
    void'($urandom(setup_mem[11]));
    write_at = '{first + 4, int'($urandom_range(run_end - 1, first + 6)), run_end};

    foreach (write_at[i]) begin
      string what;
      what = $sformatf("CTRL abort in t0 + %0d after the register reset", write_at[i]);
      case_start(i == 0, 1'b0, t0);
      fork
        pulse_presetn(t0 + first - LB_RST_STAGES, 4);
      join_none
      apb_at(t0 + first + 1, 1'b1, LB_REG_CTRL, CTRL_ABORT, data, error);
      if (!error) fail($sformatf("%s: abort accepted in the register reset", what));
      apb_at(t0 + write_at[i], 1'b1, LB_REG_CTRL, CTRL_ABORT, data, error);
      if (error) fail($sformatf("%s: refused", what));
      expect_end(t0 + run_end, what);
      if (shift_index != shift_total || request_index != request_total)
        fail($sformatf("%s: %0d shifts and %0d requests, expected %0d and %0d", what,
                       shift_index, request_index, shift_total, request_total));
      idle_cycles(2);
      expect_results(32'h0, 32'h0, what);
      reg_expect(LB_REG_FIRST_SIG0, 32'h0, 1'b0, {what, ", FIRST_SIG0"});
      reg_expect(LB_REG_CTRL, 32'h0, 1'b0, {what, ", CTRL"});
      checking = 1'b0;
      wait_handshake_idle(cycle + 200);
    end
  endtask

  // BOTH RESETS WHILE THE ACKNOWLEDGE IS HIGH
  // The pins are low for eight clocks and the clock controller is reset inside
  // them, so its acknowledge is low when they end. Variants place the first
  // reset cycle at the acknowledge's rise, in its last high cycle, and at a
  // cycle drawn from the case seed.
  task automatic test_both_resets_ack();
    int t0;
    int rise;
    int firsts[3];
    if (!load_case(case_folder)) return;
    if (request_total < 1 || setup_mem[6] != 0) begin
      fail("the case needs a capture and an answering clock controller");
      return;
    end
    rise = int'(request_mem[0]) + 1 + case_latency();
    void'($urandom(setup_mem[11]));
    firsts = '{rise, rise + 3, int'($urandom_range(rise + 3, rise))};

    foreach (firsts[i]) begin
      string what;
      int first;
      logic [31:0] data;
      bit error;
      what = $sformatf("both resets from t0 + %0d", firsts[i]);
      case_start(i == 0, 1'b0, t0);
      first = t0 + firsts[i];
      cut = first;
      request_cut = first;
      fork
        begin
          to_cycle(first - LB_RST_STAGES);
          rst_n   <= 1'b0;
          presetn <= 1'b0;
          idle_cycles(8);
          rst_n   <= 1'b1;
          presetn <= 1'b1;
        end
        begin
          to_cycle(first + 2);
          occ_rst_n <= 1'b0;
          @(posedge clk);
          occ_rst_n <= 1'b1;
        end
      join_none

      at_negedge_of(first);
      if (lb_capture_ack !== 1'b1) fail($sformatf("%s: acknowledge low in the first reset cycle", what));
      for (int t = first; t < first + 7; t++) begin
        at_negedge_of(t);
        if (lb_chain_sel !== 1'b0 || lb_capture_req !== 1'b0 || lb_req_sel !== 1'b0)
          fail($sformatf("%s: chain_sel %b request %b req_sel %b in cycle t0 + %0d", what,
                         lb_chain_sel, lb_capture_req, lb_req_sel, t - t0));
      end
      if (!ended || end_cycle != first - 1)
        fail($sformatf("%s: lb_chain_sel last high in t0 + %0d, expected t0 + %0d", what,
                       end_cycle - t0, first - 1 - t0));
      check_prefix(what);

      apb_at(first + 8, 1'b0, LB_REG_STATUS, 32'h0, data, error);
      if (error || data !== 32'h0)
        fail($sformatf("%s: STATUS 0x%08x pslverr %0d in the first cycle after", what, data, error));
      checking = 1'b0;
      expect_results(32'h0, 32'h0, what);
      reg_expect(LB_REG_FIRST_SIG0, 32'h0, 1'b0, {what, ", FIRST_SIG0"});
      reg_expect(LB_REG_CFG0, CFG0_RESET, 1'b0, {what, ", CFG0"});
      wait_handshake_idle(cycle + 100);
    end
    run_case(1'b0, "run after both resets");
  endtask

  // STATUS WALK
  // The case runs as written, without its abort and with the acknowledge stuck
  // high, each from its own folder. A transfer takes two clocks, so each run is
  // made four times, reading STATUS in the even and then the odd cycles after
  // t0, and PATTERN the same way. Cycle t0 + 1 follows the start's access phase
  // and is never read. The run with the abort cannot read the cycles from the
  // one before its write to the one after, and the run without the abort is
  // the same up to the write, so it reads the first two of them.
  task automatic walk_access(input int access, input bit write, input logic [11:0] address,
                             input logic [31:0] data, output logic [31:0] read_data,
                             output bit error);
    if (access == apb_access + 2) apb_now(write, address, data, read_data, error);
    else apb_at(access, write, address, data, read_data, error);
  endtask

  function automatic void walk_check(input int access, input bit pattern_pass,
                                     input logic [31:0] data, input bit error,
                                     inout logic [7:0] states, input string what);
    int line;
    logic [31:0] expected;
    line = access - base - 1;
    if (line < 0 || line >= trace_total || int'(trace_mem[line][95:64]) != access - base) begin
      fail($sformatf("%s: no model value for t0 + %0d", what, access - base));
      return;
    end
    if (pattern_pass) expected = trace_mem[line][31:0];
    else expected = {15'h0, req_sel_seen[access%64], trace_mem[line][47:32]};
    if (error || data !== expected)
      fail($sformatf("%s: 0x%08x pslverr %0d in t0 + %0d, expected 0x%08x", what, data, error,
                     access - base, expected));
    if (!pattern_pass) states[expected[3:1]] = 1'b1;
  endfunction

  task automatic walk_run(input int pass, input bit with_reset, input int abort_at,
                          inout logic [7:0] states, input string what);
    int t0;
    int next;
    int last;
    int held;
    bit holding;
    bit pattern_pass;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] held_data;
    bit error;
    bit held_error;
    bit abort_due;
    pattern_pass = pass >= 2;
    address = pattern_pass ? LB_REG_PATTERN : LB_REG_STATUS;
    abort_due = abort_at != 0;
    holding = 1'b0;
    case_start(with_reset, 1'b0, t0);
    next = t0 + 2 + pass % 2;
    last = t0 + trace_total;

    // Each read is checked after the next transfer, once lb_req_sel of its
    // access cycle has been recorded.
    while (next <= last) begin
      if (abort_due && next >= t0 + abort_at - 1) begin
        walk_access(t0 + abort_at, 1'b1, LB_REG_CTRL, setup_mem[13] | CTRL_ABORT, data, error);
        if (error) fail($sformatf("%s: abort refused", what));
        next = t0 + abort_at + (next == t0 + abort_at ? 2 : 3);
        abort_due = 1'b0;
        continue;
      end
      walk_access(next, 1'b0, address, 32'h0, data, error);
      if (holding) walk_check(held, pattern_pass, held_data, held_error, states, what);
      held = next;
      held_data = data;
      held_error = error;
      holding = 1'b1;
      next += 2;
    end
    @(negedge clk);
    if (holding) walk_check(held, pattern_pass, held_data, held_error, states, what);
    case_finish(what);
  endtask

  task automatic test_status_walk();
    string root;
    string variants[3];
    string labels[3];
    int abort_at;
    logic [7:0] states;
    root = case_folder;
    variants = '{"", "/full", "/stuck"};
    labels = '{"run with its abort", "run without the abort", "acknowledge stuck high"};
    states = '0;
    foreach (variants[v]) begin
      if (!load_case({root, variants[v]})) return;
      if (trace_total < 1) begin
        fail($sformatf("%s%s/status.hex missing", root, variants[v]));
        return;
      end
      abort_at = int'(setup_mem[10]);
      setup_mem[10] = 0;
      if (abort_at != 0 && abort_at < 4) begin
        fail("the abort must follow the first reads");
        return;
      end
      for (int pass = 0; pass < 4; pass++) begin
        string what;
        string register_name;
        string parity;
        register_name = "STATUS";
        if (pass >= 2) register_name = "PATTERN";
        parity = "even";
        if (pass % 2 == 1) parity = "odd";
        what = $sformatf("%s, %s in %s cycles", labels[v], register_name, parity);
        walk_run(pass, v == 0 && pass == 0, abort_at, states, what);
      end
    end
    if (states !== 8'hff) fail($sformatf("STATUS states read 0x%02x, expected all eight", states));
    occ.mode = OCC_ANSWER;
    reset_occ();
  endtask

  // STATUS WALK THROUGH A REGISTER RESET
  // The case's abort cycle places a register reset instead of a CTRL abort. presetn is low for
  // four clocks, so the register domain is in reset from t0 + abort_cycle + 1, where the model
  // starts the abort. The root folder places it in a capture of the second phase, so the run
  // goes on in state 7, and the shift folder in a load, where the run ends at once. Reads in the
  // reset are refused, and every other read must equal the model's trace.
  function automatic void preset_walk_check(input int access, input int first,
                                            input bit pattern_pass, input logic [31:0] data,
                                            input bit error, inout logic [7:0] states,
                                            input string what);
    if (access >= base + first && access < base + first + 4) begin
      if (error !== 1'b1 || data !== 32'h0)
        fail($sformatf("%s: 0x%08x pslverr %0d in t0 + %0d in the register reset", what, data,
                       error, access - base));
    end else walk_check(access, pattern_pass, data, error, states, what);
  endfunction

  task automatic preset_walk_run(input int pass, input bit with_reset, input int first,
                                 inout logic [7:0] states, input string what);
    int t0;
    int next;
    int last;
    int held;
    int run_end;
    bit holding;
    bit pattern_pass;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] held_data;
    bit error;
    bit held_error;
    pattern_pass = pass >= 2;
    address = pattern_pass ? LB_REG_PATTERN : LB_REG_STATUS;
    holding = 1'b0;
    run_end = int'(result_mem[0]);
    case_start(with_reset, 1'b0, t0);
    fork
      pulse_presetn(t0 + first - LB_RST_STAGES, 4);
    join_none
    next = t0 + 2 + pass % 2;
    last = t0 + trace_total;

    while (next <= last) begin
      walk_access(next, 1'b0, address, 32'h0, data, error);
      if (holding)
        preset_walk_check(held, first, pattern_pass, held_data, held_error, states, what);
      held = next;
      held_data = data;
      held_error = error;
      holding = 1'b1;
      next += 2;
    end
    @(negedge clk);
    if (holding) preset_walk_check(held, first, pattern_pass, held_data, held_error, states, what);

    if (!ended || end_cycle != t0 + run_end)
      fail($sformatf("%s: lb_chain_sel last high in t0 + %0d, expected t0 + %0d", what,
                     end_cycle - t0, run_end));
    if (shift_index != shift_total || request_index != request_total)
      fail($sformatf("%s: %0d shifts and %0d requests, expected %0d and %0d", what, shift_index,
                     request_index, shift_total, request_total));
    checking = 1'b0;
    reg_expect(LB_REG_RESULT, 32'h0, 1'b0, {what, ", RESULT"});
    reg_expect(LB_REG_ERR, 32'h0, 1'b0, {what, ", ERR"});
    reg_expect(LB_REG_FAILS, 32'h0, 1'b0, {what, ", FAILS"});
    reg_expect(LB_REG_FIRST_SIG0, 32'h0, 1'b0, {what, ", FIRST_SIG0"});
    reg_expect(LB_REG_LAST_SIG0, 32'h0, 1'b0, {what, ", LAST_SIG0"});
    reg_expect(LB_REG_LAST_SIG1, 32'h0, 1'b0, {what, ", LAST_SIG1"});
    reg_expect(LB_REG_IRQ_STATUS, 32'h0, 1'b0, {what, ", IRQ_STATUS"});
    reg_expect(LB_REG_CFG0, CFG0_RESET, 1'b0, {what, ", CFG0"});
    wait_handshake_idle(cycle + 200);
  endtask

  task automatic test_status_preset();
    string root;
    string variants[2];
    string labels[2];
    int first;
    logic [7:0] states;
    root = case_folder;
    variants = '{"", "/shift"};
    labels = '{"register reset in a capture", "register reset in a load"};
    states = '0;
    foreach (variants[v]) begin
      if (!load_case({root, variants[v]})) return;
      first = int'(setup_mem[10]) + 1;
      setup_mem[10] = 0;
      if (trace_total < 1 || first < 8 || trace_total < int'(result_mem[0]) + 8) begin
        fail($sformatf("%s%s: no register reset or no trace past it", root, variants[v]));
        return;
      end
      if (v == 0 && (int'(result_mem[0]) < first + 5 || trace_mem[first+3][35:33] !== 3'd7)) begin
        fail("the capture folder must keep the run going in state 7 after the register reset");
        return;
      end
      if (v == 1 && int'(result_mem[0]) != first) begin
        fail("the shift folder must end the run in the first cycle of the register reset");
        return;
      end
      for (int pass = 0; pass < 4; pass++) begin
        string what;
        string register_name;
        string parity;
        register_name = "STATUS";
        if (pass >= 2) register_name = "PATTERN";
        parity = "even";
        if (pass % 2 == 1) parity = "odd";
        what = $sformatf("%s, %s in %s cycles", labels[v], register_name, parity);
        preset_walk_run(pass, v == 0 && pass == 0, first, states, what);
      end
    end
    if (states[7] !== 1'b1 || states[0] !== 1'b1)
      fail($sformatf("STATUS states read 0x%02x, expected 7 and 0 among them", states));
  endtask

  // PROG_CMD ACROSS A CONTROLLER RESET
  // rst_n is low for four clocks from cycle p, so the controller is in reset from p + 3 to
  // p + 6. A command with increment, a write and then a read, is placed in every cycle from
  // p - 3 to p + 10 and must be refused exactly in the reset.
  task automatic test_prog_cmd_sweep();
    localparam int LENGTH = 4;
    logic [31:0] target_word[8];
    logic [31:0] next_word[8];
    logic [31:0] staged[8];
    logic [31:0] expected_stage[8];
    logic [31:0] expected_word[8];
    logic [31:0] data;
    logic [7:0] address;
    bit error;
    bit refused;
    int pin;
    string what;
    if (!load_case(case_folder)) return;
    void'($urandom(setup_mem[11]));
    power_up();
    for (int variant = 0; variant < 2; variant++)
      for (int offset = -3; offset <= LENGTH + LB_RST_STAGES + 3; offset++) begin
        what = $sformatf("PROG_CMD %s in p %s %0d", variant == 0 ? "write" : "read",
                         offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
        refused = offset >= LB_RST_STAGES && offset < LB_RST_STAGES + LENGTH;
        address = 8'($urandom_range(254, 0));
        for (int i = 0; i < LB_STAGE_WORDS; i++) begin
          target_word[i] = $urandom;
          next_word[i] = $urandom;
          staged[i] = $urandom;
        end
        write_word(address, target_word);
        write_word(address + 8'd1, next_word);
        reg_write(LB_REG_PROG_ADDR, 32'(address), 1'b0, "PROG_ADDR");
        for (int i = 0; i < LB_STAGE_WORDS; i++)
          reg_write(LB_REG_PROG_DATA0 + 12'(4 * i), staged[i], 1'b0, "PROG_DATA");
        for (int i = 0; i < LB_STAGE_WORDS; i++) begin
          expected_stage[i] = variant == 1 && !refused ? target_word[i] : staged[i];
          expected_word[i] = variant == 0 && !refused ? staged[i] : target_word[i];
        end

        @(negedge clk);
        pin = cycle + 12;
        fork
          pulse_rst(pin, LENGTH);
        join_none
        apb_at(pin + offset, 1'b1, LB_REG_PROG_CMD, variant == 0 ? 32'h5 : 32'h6, data, error);
        if (error !== refused)
          fail($sformatf("%s: pslverr %0d, expected %0d", what, error, refused));
        apb_now(1'b0, LB_REG_PROG_DATA0, 32'h0, data, error);
        if (error || data !== expected_stage[0])
          fail($sformatf("%s: PROG_DATA0 0x%08x pslverr %0d in the next transfer, expected 0x%08x",
                         what, data, error, expected_stage[0]));
        while (cycle <= pin + LENGTH + LB_RST_STAGES) @(negedge clk);

        reg_expect(LB_REG_PROG_ADDR, 32'(refused ? address : 8'(address + 8'd1)), 1'b0,
                   {what, ", PROG_ADDR"});
        for (int i = 0; i < LB_STAGE_WORDS; i++)
          reg_expect(LB_REG_PROG_DATA0 + 12'(4 * i), expected_stage[i], 1'b0,
                     $sformatf("%s, staged PROG_DATA%0d", what, i));
        expect_word(address, expected_word, what);
        expect_word(address + 8'd1, next_word, {what, ", next word"});
      end
  endtask

  // RESET PINS AT DIFFERENT EDGES
  // Each entry drives rst_n and presetn low for some clocks from offsets to a common origin.
  // The handshake is in reset in the cycles in which both domains are, so the request falls in
  // the first of them, and a pair that does not overlap leaves it open. The clock controller is
  // reset in the same cycles. The short list holds pulses whose pins are low together for only
  // one to three clocks.
  typedef struct {
    int ctrl_first;
    int ctrl_last;
    int regs_first;
    int regs_last;
    int both_first;
    int both_last;
    int last;
  } edge_t;

  int edge_rst_at[$];
  int edge_rst_len[$];
  int edge_preset_at[$];
  int edge_preset_len[$];

  function automatic void add_edge(input int rst_at, input int rst_len, input int preset_at,
                                   input int preset_len);
    edge_rst_at.push_back(rst_at);
    edge_rst_len.push_back(rst_len);
    edge_preset_at.push_back(preset_at);
    edge_preset_len.push_back(preset_len);
  endfunction

  function automatic void edge_list(input bit short);
    edge_rst_at.delete();
    edge_rst_len.delete();
    edge_preset_at.delete();
    edge_preset_len.delete();
    if (short) begin
      for (int d = 1; d <= 3; d++) begin
        add_edge(0, 4, d, 4);
        add_edge(d, 4, 0, 4);
      end
      return;
    end

    // falling together, rising together or apart
    add_edge(0, 8, 0, 8);
    add_edge(0, 8, 0, 10);
    add_edge(0, 10, 0, 8);

    // one pin 1 to 4 clocks later, released in the same or the other order
    for (int d = 1; d <= 4; d++) begin
      add_edge(0, 8, d, 8);
      add_edge(0, d + 10, d, 8);
      add_edge(d, 8, 0, 8);
      add_edge(d, 8, 0, d + 10);
    end

    // falling together for four clocks, touching, apart
    add_edge(0, 4, 0, 4);
    add_edge(0, 4, 4, 4);
    add_edge(4, 4, 0, 4);
    add_edge(0, 4, 10, 4);
    add_edge(10, 4, 0, 4);
  endfunction

  function automatic string edge_name(input int index);
    return $sformatf("rst_n low %0d clocks from o + %0d, presetn %0d from o + %0d",
                     edge_rst_len[index], edge_rst_at[index], edge_preset_len[index],
                     edge_preset_at[index]);
  endfunction

  function automatic edge_t edge_at(input int origin, input int index);
    edge_t e;
    e.ctrl_first = origin + edge_rst_at[index] + LB_RST_STAGES;
    e.ctrl_last = e.ctrl_first + edge_rst_len[index] - 1;
    e.regs_first = origin + edge_preset_at[index] + LB_RST_STAGES;
    e.regs_last = e.regs_first + edge_preset_len[index] - 1;
    e.both_first = e.ctrl_first > e.regs_first ? e.ctrl_first : e.regs_first;
    e.both_last = e.ctrl_last < e.regs_last ? e.ctrl_last : e.regs_last;
    e.last = e.ctrl_last > e.regs_last ? e.ctrl_last : e.regs_last;
    return e;
  endfunction

  task automatic edge_drive(input int origin, input int index, input edge_t e);
    fork
      pulse_rst(origin + edge_rst_at[index], edge_rst_len[index]);
      pulse_presetn(origin + edge_preset_at[index], edge_preset_len[index]);
    join_none
    if (e.both_first <= e.both_last)
      fork
        begin
          to_cycle(e.both_first);
          occ_rst_n <= 1'b0;
          idle_cycles(e.both_last - e.both_first + 1);
          occ_rst_n <= 1'b1;
        end
      join_none
  endtask

  // Checks the request, lb_req_sel and lb_chain_sel from the origin to a few clocks after the
  // later reset. With room between two resets that do not overlap, RESULT, ERR and STATUS are
  // read there: after the controller reset they hold what the run left, after the register
  // reset they read as reset, and STATUS shows a running capture in state 7.
  task automatic edge_watch(input int origin, input edge_t e, input bit running,
                            input logic [31:0] ctrl_result, input logic [31:0] ctrl_err,
                            input string what);
    bit overlap;
    bit ctrl_first;
    int gap_first;
    int gap_last;
    overlap = e.both_first <= e.both_last;
    ctrl_first = e.ctrl_first < e.regs_first;
    gap_first = (ctrl_first ? e.ctrl_last : e.regs_last) + 1;
    gap_last = (ctrl_first ? e.regs_first : e.ctrl_first) - 1;
    fork
      begin
        bit reported;
        reported = 1'b0;
        for (int t = origin; t <= e.last + 6; t++) begin
          logic open;
          logic selected;
          at_negedge_of(t);
          open = !overlap || t < e.both_first;
          selected = running && t < e.ctrl_first;
          if (!reported && (lb_capture_req !== open || lb_req_sel !== open ||
                            lb_chain_sel !== selected)) begin
            fail($sformatf("%s: request %b req_sel %b chain_sel %b in o + %0d, expected %b %b %b",
                           what, lb_capture_req, lb_req_sel, lb_chain_sel, t - origin, open, open,
                           selected));
            reported = 1'b1;
          end
        end
      end
      if (!overlap && gap_last - gap_first >= 5) begin
        logic [31:0] data[3];
        logic [31:0] expected[3];
        bit error[3];
        apb_at(gap_first, 1'b0, LB_REG_RESULT, 32'h0, data[0], error[0]);
        apb_now(1'b0, LB_REG_ERR, 32'h0, data[1], error[1]);
        apb_now(1'b0, LB_REG_STATUS, 32'h0, data[2], error[2]);
        expected[0] = ctrl_first ? ctrl_result : 32'h0;
        expected[1] = ctrl_first ? ctrl_err : 32'h0;
        expected[2] = running && !ctrl_first ? 32'h0001_000f : 32'h0001_0000;
        for (int i = 0; i < 3; i++)
          if (error[i] || data[i] !== expected[i])
            fail($sformatf("%s: read %0d between the resets 0x%08x pslverr %0d, expected 0x%08x",
                           what, i, data[i], error[i], expected[i]));
      end
    join
  endtask

  task automatic test_reset_edges(input bit short);
    string root;
    int t0;
    int rise;
    int origin;
    edge_t e;
    logic [31:0] cut_values[7];
    if (!load_case(case_folder)) return;
    root = case_folder;
    if (request_total < 1 || setup_mem[6] != OCC_ANSWER || case_latency() < 24 ||
        int'(setup_mem[3]) < case_latency() + 8) begin
      fail("the case needs a first request that waits at least 24 clocks inside its window");
      return;
    end
    edge_list(short);

    // DURING A RUN, THE FIRST REQUEST WAITING FOR ITS ACKNOWLEDGE
    // The run ends when the controller reset begins, whichever pin falls first, because a
    // register reset alone waits for the handshake.
    foreach (edge_rst_at[i]) begin
      string what;
      what = {"run, ", edge_name(i)};
      case_start(i == 0, 1'b0, t0);
      rise = t0 + int'(request_mem[0]);
      origin = rise;
      e = edge_at(origin, i);
      if (e.last + 6 >= rise + 3 + case_latency()) begin
        fail($sformatf("%s: the acknowledge would rise inside the resets", what));
        return;
      end
      cut = e.ctrl_first;
      request_cut = e.ctrl_first;
      cut_expected(e.ctrl_first - t0, cut_values);
      edge_drive(origin, i, e);
      edge_watch(origin, e, 1'b1, cut_values[0], cut_values[6], what);
      if (!ended || end_cycle != e.ctrl_first - 1)
        fail($sformatf("%s: lb_chain_sel last high in o + %0d, expected o + %0d", what,
                       end_cycle - origin, e.ctrl_first - 1 - origin));
      check_prefix(what);
      checking = 1'b0;
      expect_results(32'h0, 32'h0, what);
      reg_expect(LB_REG_FIRST_SIG0, 32'h0, 1'b0, {what, ", FIRST_SIG0"});
      reg_expect(LB_REG_CFG0, CFG0_RESET, 1'b0, {what, ", CFG0"});
      wait_handshake_idle(cycle + 200);
      run_case(1'b0, {"next run after the ", what});
    end

    // IDLE, THE REQUEST OF A RUN THAT ENDED AT THE LIMIT STILL OPEN
    if (!load_case({root, "/silent"})) return;
    if (setup_mem[6] != OCC_SILENT || (result_mem[7] & ERR_CLOCK) == 0) begin
      fail("the silent folder must end its run at the limit");
      return;
    end
    foreach (edge_rst_at[i]) begin
      string what;
      what = {"idle, ", edge_name(i)};
      run_case(1'b0, "run to the limit");
      if (lb_capture_req !== 1'b1 || lb_req_sel !== 1'b1)
        fail($sformatf("%s: the request is not open after the limit", what));
      origin = cycle + 4;
      e = edge_at(origin, i);
      edge_drive(origin, i, e);
      edge_watch(origin, e, 1'b0, result_mem[1], result_mem[7], what);
      expect_results(32'h0, 32'h0, what);
      occ.mode = OCC_ANSWER;
      wait_handshake_idle(cycle + 200);
      if (lb_req_sel !== 1'b0) fail($sformatf("%s: lb_req_sel high after the handshake", what));
    end
    if (!load_case(root)) return;
    run_case(1'b0, "answered run after the resets");
  endtask

  // A PHASE OF 2^24 PATTERNS
  // Shifts and requests are counted only, and the waits between the PATTERN
  // reads of probes.hex are made by time, because clock-by-clock waits would
  // dominate the run.
  task automatic test_pattern_wrap();
    int t0;
    int run_end;
    int patterns;
    logic [31:0] data;
    bit error;
    if (!load_case(case_folder)) return;
    run_end = int'(result_mem[0]);
    patterns = int'(program_mem[setup_mem[4]][151:128]) + 1;
    if (probe_total < 6 || shift_total != 0 || case_l() != 1) begin
      fail("the case is not a long run at L = 1 with its PATTERN reads");
      return;
    end
    watchdog_limit = 32'h7fff_ffff;
    case_start(1'b1, 1'b0, t0);
    count_only = 1'b1;
    watchdog_limit = t0 + run_end + 100_000;

    for (int i = 0; i < probe_total; i++) begin
      int access;
      access = t0 + int'(probe_mem[i][63:32]);
      if (access > t0 + run_end && !ended) begin
        skip_to(t0 + run_end);
        wait_end(t0 + run_end + 2);
        if (end_cycle != t0 + run_end)
          fail($sformatf("run ended in t0 + %0d, expected t0 + %0d", end_cycle - t0, run_end));
      end
      skip_to(access);
      apb_at(access, 1'b0, LB_REG_PATTERN, 32'h0, data, error);
      if (error || data !== probe_mem[i][31:0])
        fail($sformatf("PATTERN 0x%08x pslverr %0d in t0 + %0d, expected 0x%08x", data, error,
                       access - t0, probe_mem[i][31:0]));
    end
    if (!ended) fail("the run did not end before the last PATTERN read");
    if (shift_index != patterns + 1 || request_index != patterns)
      fail($sformatf("%0d shifts and %0d requests, expected %0d and %0d", shift_index,
                     request_index, patterns + 1, patterns));
    check_results("2^24 patterns");
    checking = 1'b0;
  endtask

  task automatic run_test(input string name);
    case (name)
      "case": test_case();
      "reg_reset": test_reg_reset();
      "reg_refused": test_reg_refused();
      "reg_w1c": test_reg_w1c();
      "reg_irq": test_reg_irq();
      "lb2_start_stuck": test_lb2_start_stuck();
      "lb1_poll": test_lb1_poll();
      "lb1_reset_cut": test_lb1_reset_cut();
      "lb2_capture_stuck": test_lb2_capture_stuck();
      "lb4_reset_hs": test_lb4_reset_hs();
      "lb4_limit_late": test_lb4_limit_late();
      "lb4_midrun": test_lb4_midrun();
      "lb4_prog_access": test_lb4_prog_access();
      "reset_counts": test_reset_counts();
      "prog_cmd_reset": test_prog_cmd_reset();
      "abort_after_preset": test_abort_after_preset();
      "both_resets_ack": test_both_resets_ack();
      "status_walk": test_status_walk();
      "status_preset": test_status_preset();
      "prog_cmd_sweep": test_prog_cmd_sweep();
      "reset_edges": test_reset_edges(1'b0);
      "reset_edges_short": test_reset_edges(1'b1);
      "pattern_wrap": test_pattern_wrap();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
