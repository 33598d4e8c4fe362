  // CONTROLLER VECTOR FILES
  logic [543:0] lb_shift_lines  [  LB_SHIFT_MAX];
  logic [ 31:0] lb_request_lines[LB_REQUEST_MAX];
  logic [255:0] lb_program      [           256];

  localparam logic [31:0] LB_CTRL_START = 32'h1;
  localparam integer LB_SETUP_LINES = 14;
  localparam integer LB_RESULT_LINES = 10;
  localparam integer LB_SETTLE_LIMIT = 8192;
  localparam integer LB_RESET_CLOCKS = 4;

  task automatic expect_lb_reg(input string name, input logic [11:0] address,
                               input logic [31:0] mask, input logic [31:0] expected);
    logic [31:0] data;
    lb_read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      mismatch($sformatf("%s expected 0x%08h seen 0x%08h (mask 0x%08h)", name, expected & mask,
                         data & mask, mask));
    end
  endtask

  // REGISTERS AFTER A CONTROLLER RESET
  // cuts.hex gives the registers after every compare of the run. A reset
  // keeps those of the last compare before its first cycle.
  task automatic expect_lb_cut(input string folder, input int reset_from);
    logic [255:0] cuts[LB_REQUEST_MAX];
    logic [31:0] values[7];
    int lines;
    lines = u_chains.count_lines({folder, "/cuts.hex"});
    if (lines < 0 || lines > LB_REQUEST_MAX) begin
      mismatch($sformatf("cuts.hex has %0d lines", lines));
      return;
    end
    if (lines > 0) $readmemh({folder, "/cuts.hex"}, cuts, 0, lines - 1);
    values = '{32'h1, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0};
    for (int i = 0; i < lines; i++) begin
      if (int'(cuts[i][255:224]) < reset_from) begin
        for (int r = 0; r < 7; r++) values[r] = cuts[i][224-32*r-1-:32];
      end
    end
    expect_lb_reg("RESULT after the controller reset", LB_REG_RESULT, 32'hFFFF_FFFF, values[0]);
    expect_lb_reg("FAILS after the controller reset", LB_REG_FAILS, 32'hFFFF_FFFF, values[1]);
    expect_lb_reg("FIRST_SIG0 after the controller reset", LB_REG_FIRST_SIG0, 32'hFFFF_FFFF,
                  values[2]);
    expect_lb_reg("FIRST_SIG1 after the controller reset", LB_REG_FIRST_SIG1, 32'hFFFF_FFFF,
                  values[3]);
    expect_lb_reg("LAST_SIG0 after the controller reset", LB_REG_LAST_SIG0, 32'hFFFF_FFFF,
                  values[4]);
    expect_lb_reg("LAST_SIG1 after the controller reset", LB_REG_LAST_SIG1, 32'hFFFF_FFFF,
                  values[5]);
    expect_lb_reg("ERR after the controller reset", LB_REG_ERR, 32'hFFFF_FFFF, values[6]);
  endtask

  // CONTROLLER RUN
  // Cycle 0 is the access phase of the CTRL write that starts the run. With
  // reset_capture set, the controller's rst_n alone takes effect one clock
  // after the second request rises, before the acknowledge.
  task automatic run_lbist(input string folder, input bit reset_capture = 1'b0);
    logic [31:0] setup[LB_SETUP_LINES];
    logic [31:0] result[LB_RESULT_LINES];
    int shift_count;
    int request_count;
    int active;
    int length;
    int cadence;
    int window;
    int deadline;
    int expect_kind;
    int abort_cycle;
    int words;
    logic [31:0] ctrl;
    int reset_cycle;  // lb_rst_n is low from this cycle, -1 for none
    int reset_from;  // first cycle of the controller reset
    int expected_shifts;
    int expected_requests;
    int expected_end;

    // RUN STATE
    int cycle;
    int shift_index;
    int request_index;
    int end_cycle;
    int quiet;
    bit ended;
    bit finished;
    bit previous_request;
    logic [31:0] data;
    logic [31:0] seen_result;
    logic [31:0] seen_fails;
    logic [31:0] seen_err;
    bit error;

    // LOAD
    if (!load_file({folder, "/setup.hex"}, LB_SETUP_LINES, LB_SETUP_LINES)) return;
    if (!load_file({folder, "/result.hex"}, LB_RESULT_LINES, LB_RESULT_LINES)) return;
    $readmemh({folder, "/setup.hex"}, setup, 0, LB_SETUP_LINES - 1);
    $readmemh({folder, "/result.hex"}, result, 0, LB_RESULT_LINES - 1);
    shift_count = int'(result[8]);
    request_count = int'(result[9]);
    if (!load_file({folder, "/program.hex"}, 256, 256)) return;
    if (!load_file({folder, "/shifts.hex"}, shift_count, LB_SHIFT_MAX)) return;
    if (!load_file({folder, "/requests.hex"}, request_count, LB_REQUEST_MAX)) return;
    $readmemh({folder, "/program.hex"}, lb_program, 0, 255);
    if (shift_count > 0) $readmemh({folder, "/shifts.hex"}, lb_shift_lines, 0, shift_count - 1);
    if (request_count > 0)
      $readmemh({folder, "/requests.hex"}, lb_request_lines, 0, request_count - 1);
    for (int i = 1; i < shift_count; i++) begin
      if (lb_shift_lines[i][543:512] <= lb_shift_lines[i-1][543:512]) begin
        mismatch($sformatf("shifts.hex line %0d is not later than line %0d", i, i - 1));
        return;
      end
    end

    active = int'(setup[0]);
    length = int'(setup[1]);
    cadence = int'(setup[2]);
    window = int'(setup[3]);
    deadline = int'(setup[8]);
    expect_kind = int'(setup[9]);
    abort_cycle = int'(setup[10]);
    words = int'(setup[12]);
    ctrl = setup[13] | LB_CTRL_START;

    // CASES THE REAL CLOCK CONTROLLER CAN RUN
    if (setup[6] != 0) begin
      mismatch($sformatf("clock-controller mode %0d needs a model of the clock controller", setup[6]));
      return;
    end
    if (expect_kind > 1) begin
      mismatch($sformatf("expectation kind %0d unknown", expect_kind));
      return;
    end
    if (abort_cycle != 0) begin
      mismatch($sformatf("abort in cycle %0d cannot be run here", abort_cycle));
      return;
    end
    if (words < 1 || words > 256) begin
      mismatch($sformatf("%0d program words", words));
      return;
    end

    // RESET POINT
    reset_cycle = -1;
    reset_from = -1;
    if (reset_capture) begin
      if (request_count < 2) begin
        mismatch($sformatf("%0d requests leave no second capture to reset in", request_count));
        return;
      end
      reset_from = int'(lb_request_lines[1]) + 1;
      reset_cycle = reset_from - LB_RST_STAGES;
    end

    expected_shifts = shift_count;
    expected_requests = request_count;
    expected_end = int'(result[0]);
    if (reset_from >= 0) begin
      expected_shifts = 0;
      while (expected_shifts < shift_count &&
             int'(lb_shift_lines[expected_shifts][543:512]) < reset_from)
        expected_shifts++;
      expected_requests = 0;
      while (expected_requests < request_count &&
             int'(lb_request_lines[expected_requests]) < reset_from)
        expected_requests++;
      expected_end = reset_from - 1;

      // The raised request stays with the clock controller, which captures
      // and acknowledges it.
      occ_expected_captures = expected_requests;
    end

    // CHAINS AND CLOCK CONTROLLER
    u_chains.set_geometry(length, active);
    if (u_chains.load_items({folder, "/faults.hex"}) < 0) begin
      mismatch("faults.hex cannot be loaded into the chain model");
      return;
    end

    // PROGRAM AND CONFIGURATION
    lb_write(LB_REG_PROG_ADDR, 32'h0);
    for (int w = 0; w < words; w++) begin
      for (int i = 0; i < LB_STAGE_WORDS; i++)
        lb_write(LB_REG_PROG_DATA0 + 12'(4 * i), lb_program[w][32*i+:32]);
      lb_write(LB_REG_PROG_CMD, 32'h5);
    end
    expect_lb_reg("PROG_ADDR after the load", LB_REG_PROG_ADDR, 32'hFF, 32'(words % 256));
    lb_write(LB_REG_CFG0, (32'(length - 1) << 16) | 32'(active));
    lb_write(LB_REG_CFG1, (32'(window) << 16) | ((setup[4] & 32'hFF) << 8) | 32'(cadence - 1));

    // START
    u_lb_apb.drive_setup(1'b1, LB_REG_CTRL, ctrl, 4'hF);
    @(posedge clk);
    u_lb_apb.drive_access();

    cycle = 0;
    shift_index = 0;
    request_index = 0;
    end_cycle = -1;
    quiet = 0;
    ended = 1'b0;
    finished = 1'b0;
    previous_request = 1'b0;

    while (!finished) begin
      bit in_reset;
      bit expect_shift;
      bit expect_rise;
      bit rise;

      if (cycle == reset_cycle) lb_rst_n <= 1'b0;
      if (reset_cycle >= 0 && cycle == reset_cycle + LB_RESET_CLOCKS) lb_rst_n <= 1'b1;

      @(negedge clk);

      // CHECK IN THE MIDDLE OF THE CYCLE
      if (cycle == 0) begin
        u_lb_apb.sample(data, error);
        if (error) mismatch($sformatf("CTRL write 0x%08h completed with PSLVERR", ctrl));
      end

      in_reset = reset_from >= 0 && cycle >= reset_from;

      // Shifts
      expect_shift = shift_index < expected_shifts &&
          int'(lb_shift_lines[shift_index][543:512]) == cycle;
      if (expect_shift) begin
        if (lb_shift_en !== 1'b1) begin
          mismatch($sformatf("cycle %0d shift %0d expected, lb_shift_en is %b", cycle, shift_index,
                             lb_shift_en));
        end else if (lb_scan_in !== lb_shift_lines[shift_index][NCH-1:0]) begin
          mismatch($sformatf("cycle %0d lb_scan_in of shift %0d expected 0x%0h seen 0x%0h", cycle,
                             shift_index, lb_shift_lines[shift_index][NCH-1:0], lb_scan_in));
        end
        shift_index++;
      end else if (lb_shift_en !== 1'b0) begin
        mismatch($sformatf("cycle %0d lb_shift_en is %b, next expected shift %0d of %0d", cycle,
                           lb_shift_en, shift_index, expected_shifts));
      end
      if (in_reset && (lb_scan_in !== '0 || lb_chain_sel !== 1'b0)) begin
        mismatch($sformatf("cycle %0d in the controller reset: lb_chain_sel %b, lb_scan_in 0x%0h",
                           cycle, lb_chain_sel, lb_scan_in));
      end

      // Requests
      if (lb_capture_req !== 1'b0 && lb_capture_req !== 1'b1)
        mismatch($sformatf("cycle %0d lb_capture_req is %b", cycle, lb_capture_req));
      rise = lb_capture_req === 1'b1 && !previous_request;
      expect_rise = request_index < expected_requests &&
          int'(lb_request_lines[request_index]) == cycle;
      if (expect_rise && !rise) begin
        mismatch($sformatf("cycle %0d request %0d expected to rise, lb_capture_req is %b", cycle,
                           request_index, lb_capture_req));
      end else if (rise && !expect_rise) begin
        mismatch($sformatf("cycle %0d lb_capture_req rises, next expected request %0d of %0d",
                           cycle, request_index, expected_requests));
      end
      if (expect_rise) request_index++;
      previous_request = lb_capture_req === 1'b1;

      // End of the run
      if (!ended) begin
        if (cycle == 0) begin
          if (lb_chain_sel !== 1'b0)
            mismatch($sformatf("lb_chain_sel is %b in the start cycle", lb_chain_sel));
        end else if (lb_chain_sel !== 1'b1) begin
          ended = 1'b1;
          end_cycle = cycle - 1;
          if (lb_chain_sel !== 1'b0)
            mismatch($sformatf("cycle %0d lb_chain_sel is %b", cycle, lb_chain_sel));
        end
        if (!ended && cycle > deadline) begin
          mismatch($sformatf("run has not ended by cycle %0d", deadline));
          return;
        end
      end else if (lb_chain_sel !== 1'b0) begin
        mismatch($sformatf("cycle %0d lb_chain_sel is %b after the end in cycle %0d", cycle,
                           lb_chain_sel, end_cycle));
      end

      // Settle until the handshake is idle and the reset is over
      if (ended && lb_req_sel === 1'b0 && lb_capture_req === 1'b0 && occ_capture_ack === 1'b0 &&
          (reset_cycle < 0 || cycle > reset_cycle + LB_RESET_CLOCKS + LB_RST_STAGES))
        quiet++;
      else quiet = 0;
      if (quiet >= 8 && cycle > expected_end + 8) finished = 1'b1;
      if (ended && cycle > end_cycle + LB_SETTLE_LIMIT) begin
        mismatch($sformatf("handshake still busy %0d cycles after the end", LB_SETTLE_LIMIT));
        return;
      end

      if (!finished) begin
        @(posedge clk);
        cycle++;
      end
    end
    @(posedge clk);

    // SCHEDULE
    check_value("end cycle", 64'(expected_end), 64'(end_cycle));
    check_value("shifts", 64'(expected_shifts), 64'(shift_index));
    check_value("requests", 64'(expected_requests), 64'(request_index));

    // RESULTS
    lb_read(LB_REG_RESULT, seen_result);
    lb_read(LB_REG_FAILS, seen_fails);
    lb_read(LB_REG_ERR, seen_err);
    expect_lb_reg("STATUS after the end", LB_REG_STATUS, 32'h1_000F, 32'h0);
    if (reset_from >= 0) begin
      expect_lb_cut(folder, reset_from);
    end else if (expect_kind == 0) begin
      check_value("RESULT", 64'(result[1]), 64'(seen_result));
      check_value("FAILS", 64'(result[2]), 64'(seen_fails));
      expect_lb_reg("FIRST_SIG0", LB_REG_FIRST_SIG0, 32'hFFFF_FFFF, result[3]);
      expect_lb_reg("FIRST_SIG1", LB_REG_FIRST_SIG1, 32'hFFFF_FFFF, result[4]);
      expect_lb_reg("LAST_SIG0", LB_REG_LAST_SIG0, 32'hFFFF_FFFF, result[5]);
      expect_lb_reg("LAST_SIG1", LB_REG_LAST_SIG1, 32'hFFFF_FFFF, result[6]);
      check_value("ERR", 64'(result[7]), 64'(seen_err));
    end else begin
      check_value("RESULT done and pass", 64'h2, 64'(seen_result & 32'h6));
      if (seen_fails[8:0] == 0) mismatch("no failing phase counted");
    end

    // Interrupt
    data = {27'h0, seen_err[3:0] & ctrl[12:9], seen_result[1] & ctrl[8]};
    expect_lb_reg("IRQ_STATUS", LB_REG_IRQ_STATUS, 32'h1F, data);
    @(negedge clk);
    check_value("lb_irq", 64'(data != 0), 64'(lb_irq));
    @(posedge clk);
  endtask
